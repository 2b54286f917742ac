// ============================================================================
// kay_load_check.v
// Context checks of the LOAD command
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_load_check #(
    parameter PORTS       = 8,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input wire clk,

    // Sampled in the check cycle
    input wire                      check,
    input wire [              63:0] stage_members,
    input wire [              63:0] stage_children,
    input wire [      PORTS*64-1:0] stage_port_masks,
    input wire [               1:0] stage_role,
    input wire [    `KAY_FMT_W-1:0] stage_in_fmt,
    input wire [    `KAY_FMT_W-1:0] stage_out_fmt,
    input wire [ `KAY_REDUCE_W-1:0] stage_reduce,
    input wire [   `KAY_COLL_W-1:0] stage_coll,
    input wire [  `KAY_QUOTA_W-1:0] stage_quota,
    input wire [   `KAY_PORT_W-1:0] stage_parent_port,
    input wire [   `KAY_PORT_W-1:0] stage_parent2_port,
    input wire                      stage_parent2_en,
    input wire [       4*PORTS-1:0] stage_alt_ports,
    input wire [`KAY_TIMEOUT_W-1:0] stage_timeout,
    input wire [`KAY_TIMEOUT_W-1:0] stage_ptimeout,
    input wire [  `KAY_RETRY_W-1:0] stage_retries,
    input wire                      uplink_taken,
    input wire                      status_busy,

    // Valid from the cycle after the check
    output wire                      context_fault,
    output wire [`KAY_MEMBERS_W-1:0] member_count,
    output wire [       4*PORTS-1:0] alt_map
);

  localparam MM = MAX_MEMBERS;

  localparam [63:0] MEMBER_RANGE = (MM >= 64) ? {64{1'b1}} : ((64'd1 << MM) - 64'd1);
  localparam [31:0] SLOTS_WORD = SLOTS;
  localparam [31:0] PORTS_WORD = PORTS;
  localparam [`KAY_QUOTA_W-1:0] QUOTA_MAX = SLOTS_WORD[`KAY_QUOTA_W-1:0];
  localparam [`KAY_QUOTA_W-1:0] QUOTA_PAIR = 2;
  localparam [`KAY_PORT_W:0] PORT_LIMIT = PORTS_WORD[`KAY_PORT_W:0];
  localparam [`KAY_RETRY_W-1:0] RETRIES_LINK = 2;

  // ==========================================================================
  // Port masks
  // ==========================================================================

  reg [63:0] mask_union;
  reg [63:0] mask_twice;
  reg [63:0] parent_mask;
  integer port;
  always @(*) begin
    mask_union  = 64'd0;
    mask_twice  = 64'd0;
    parent_mask = 64'd0;
    for (port = 0; port < PORTS; port = port + 1) begin
      mask_twice = mask_twice | (mask_union & stage_port_masks[port*64+:64]);
      mask_union = mask_union | stage_port_masks[port*64+:64];
      if ({29'd0, stage_parent_port} == port) begin
        parent_mask = stage_port_masks[port*64+:64];
      end
    end
  end

  // ==========================================================================
  // Member count
  // ==========================================================================

  reg [31:0] byte_counts;
  integer byte_index;
  integer bit_index;
  always @(*) begin
    byte_counts = 32'd0;
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        byte_counts[byte_index*4+:4] = byte_counts[byte_index*4+:4] +
            {3'd0, stage_members[byte_index*8+bit_index]};
      end
    end
  end

  reg [31:0] partial_count_reg;
  reg [`KAY_MEMBERS_W-1:0] count_sum;
  integer sum_index;
  always @(*) begin
    count_sum = {`KAY_MEMBERS_W{1'b0}};
    for (sum_index = 0; sum_index < 8; sum_index = sum_index + 1) begin
      count_sum = count_sum + {3'd0, partial_count_reg[sum_index*4+:4]};
    end
  end

  assign member_count = count_sum;

  // ==========================================================================
  // Field checks
  // ==========================================================================

  // FP32 comes only from other engines, and the MX formats are inputs only
  wire in_fmt_fault = (stage_in_fmt == `KAY_FMT_FP32) || (stage_in_fmt > `KAY_FMT_MX_E5M2);
  wire out_fmt_fault = (stage_out_fmt > `KAY_FMT_FP16);
  wire reduce_fault = (stage_reduce[1:0] == 2'd3);
  wire quota_fault = (stage_quota == {`KAY_QUOTA_W{1'b0}}) || (stage_quota > QUOTA_MAX);

  // An exact chunk takes a slot pair and counts two against the quota
  wire exact_fault = stage_reduce[`KAY_REDUCE_EXACT_BIT] &&
      ((stage_in_fmt != `KAY_FMT_E5M2) || (stage_reduce != `KAY_REDUCE_EXACT) ||
       (stage_quota < QUOTA_PAIR));
  wire member_fault = (|(stage_members & ~MEMBER_RANGE)) || (~|stage_members);

  // Tree fields
  wire is_leaf = (stage_role == `KAY_ROLE_LEAF);
  wire is_inter = (stage_role == `KAY_ROLE_INTER);
  wire is_root = (stage_role == `KAY_ROLE_ROOT);
  wire has_children = |stage_children;
  wire uplinked = is_leaf || is_inter;

  wire role_fault = !(is_leaf || is_inter || is_root) || (|(stage_children & ~stage_members)) ||
      (is_leaf && has_children) || (is_inter && !has_children);
  wire uplink_fault = uplinked && (({1'b0, stage_parent_port} >= PORT_LIMIT) || (|parent_mask) ||
      (stage_ptimeout == {`KAY_TIMEOUT_W{1'b0}}) || (stage_retries == {`KAY_RETRY_W{1'b0}}) ||
      uplink_taken);
  wire root_fault = is_root && has_children &&
      ((stage_retries == {`KAY_RETRY_W{1'b0}}) || (stage_timeout == {`KAY_TIMEOUT_W{1'b0}}));

  // ==========================================================================
  // Second tree checks
  // ==========================================================================

  // At least two ranks of one bitmap, without a carry chain: two in one byte,
  // or one in each of two bytes
  function automatic two_of_eight;
    input [7:0] bits;
    reg seen;
    reg two;
    integer index;
    begin
      seen = 1'b0;
      two  = 1'b0;
      for (index = 0; index < 8; index = index + 1) begin
        two  = two | (seen & bits[index]);
        seen = seen | bits[index];
      end
      two_of_eight = two;
    end
  endfunction

  function automatic one_rank;
    input [63:0] bits;
    reg [7:0] byte_any;
    reg [7:0] byte_two;
    integer index;
    begin
      for (index = 0; index < 8; index = index + 1) begin
        byte_any[index] = |bits[index*8+:8];
        byte_two[index] = two_of_eight(bits[index*8+:8]);
      end
      one_rank = (|byte_any) && !(|byte_two) && !two_of_eight(byte_any);
    end
  endfunction

  // Ports that carry members, indexed by a port field of up to 8
  reg [7:0] port_used;
  integer used_port;
  always @(*) begin
    port_used = 8'd0;
    for (used_port = 0; used_port < PORTS; used_port = used_port + 1) begin
      port_used[used_port] = |stage_port_masks[used_port*64+:64];
    end
  end

  // Second parent port
  wire parent2_root_fault = stage_parent2_en && is_root;
  wire parent2_range_fault = stage_parent2_en && ({1'b0, stage_parent2_port} >= PORT_LIMIT);
  wire parent2_same_fault = stage_parent2_en && (stage_parent2_port == stage_parent_port);
  wire parent2_member_fault = stage_parent2_en && port_used[stage_parent2_port];
  wire parent2_retry_fault = stage_parent2_en && (stage_retries < RETRIES_LINK);

  // Second port of each port
  reg [PORTS-1:0] alt_child_fault;
  reg [PORTS-1:0] alt_self_fault;
  reg [PORTS-1:0] alt_range_fault;
  reg [PORTS-1:0] alt_member_fault;
  reg [PORTS-1:0] alt_uplink_fault;
  reg [PORTS-1:0] alt_shared_fault;
  reg [PORTS-1:0] alt_enabled;
  reg [`KAY_PORT_W-1:0] alt_port;
  reg [63:0] alt_mask;
  integer alt_index;
  integer other;

  always @(*) begin
    for (alt_index = 0; alt_index < PORTS; alt_index = alt_index + 1) begin
      alt_enabled[alt_index] = stage_alt_ports[`KAY_ALT_EN(alt_index)];
      alt_port = stage_alt_ports[`KAY_ALT_PORT(alt_index)];
      alt_mask = stage_port_masks[alt_index*64+:64];
      alt_child_fault[alt_index] = !one_rank(alt_mask) || !(|(alt_mask & stage_children));
      alt_self_fault[alt_index] = ({29'd0, alt_port} == alt_index);
      alt_range_fault[alt_index] = ({1'b0, alt_port} >= PORT_LIMIT);
      alt_member_fault[alt_index] = port_used[alt_port];
      alt_uplink_fault[alt_index] = (uplinked && (alt_port == stage_parent_port)) ||
          (stage_parent2_en && (alt_port == stage_parent2_port));
      alt_shared_fault[alt_index] = 1'b0;
      for (other = 0; other < PORTS; other = other + 1) begin
        if ((other != alt_index) && stage_alt_ports[4*other+3] && (stage_alt_ports[
            `KAY_ALT_PORT(other)
            ] == alt_port)) begin
          alt_shared_fault[alt_index] = 1'b1;
        end
      end
    end
  end

  localparam LINK_FAULTS = 11;

  wire [LINK_FAULTS-1:0] link_fault = {
    |(alt_enabled & alt_shared_fault),
    |(alt_enabled & alt_uplink_fault),
    |(alt_enabled & alt_member_fault),
    |(alt_enabled & alt_range_fault),
    |(alt_enabled & alt_self_fault),
    |(alt_enabled & alt_child_fault),
    parent2_retry_fault,
    parent2_member_fault,
    parent2_same_fault,
    parent2_range_fault,
    parent2_root_fault
  };

  // Port p of each arrival port that is the enabled alt(p), for the lookup
  reg [4*PORTS-1:0] alt_map_next;
  integer arrival;
  integer map_port;
  always @(*) begin
    alt_map_next = {(4 * PORTS) {1'b0}};
    for (arrival = 0; arrival < PORTS; arrival = arrival + 1) begin
      for (map_port = 0; map_port < PORTS; map_port = map_port + 1) begin
        if (alt_enabled[map_port] && ({29'd0, stage_alt_ports[
            `KAY_ALT_PORT(map_port)
            ]} == arrival)) begin
          alt_map_next[4*arrival+:4] = alt_map_next[4*arrival+:4] | {1'b1, map_port[2:0]};
        end
      end
    end
  end

  // ==========================================================================
  // Collective checks
  // ==========================================================================

  wire is_scatter = (stage_coll == `KAY_COLL_SCATTER);
  wire is_gather = (stage_coll == `KAY_COLL_GATHER);
  wire strided = is_scatter || is_gather;

  // Ranks 0 to N - 1 leave no clear bit below a set one. Neighbouring bits are
  // compared instead of adding one to the bitmap, to keep a carry chain out of
  // the check cycle. An empty bitmap is refused by member_fault.
  wire [62:0] member_gap = stage_members[63:1] & ~stage_members[62:0];

  wire coll_fault = (stage_coll != `KAY_COLL_ALLREDUCE) && !strided;
  wire strided_tree_fault = strided && (!is_root || has_children);
  wire strided_rank_fault = strided && (|member_gap);
  wire gather_reduce_fault = is_gather && (stage_reduce != `KAY_REDUCE_SUM);

  // The staging registers hold still while a command is busy, so the union is
  // compared with them one cycle later
  reg field_fault_reg;
  reg collective_fault_reg;
  reg overlap_reg;
  reg [63:0] union_reg;
  reg [LINK_FAULTS-1:0] link_fault_reg;
  reg [4*PORTS-1:0] alt_map_reg;

  always @(posedge clk) begin
    if (check) begin
      field_fault_reg <= in_fmt_fault || out_fmt_fault || reduce_fault || quota_fault ||
          exact_fault || member_fault || role_fault || uplink_fault || root_fault || status_busy;
      collective_fault_reg <= coll_fault || strided_tree_fault || strided_rank_fault ||
          gather_reduce_fault;
      overlap_reg <= |mask_twice;
      union_reg <= mask_union;
      partial_count_reg <= byte_counts;
      link_fault_reg <= link_fault;
      alt_map_reg <= alt_map_next;
    end
  end

  assign context_fault = field_fault_reg || collective_fault_reg || overlap_reg ||
      (union_reg != stage_members) || (|link_fault_reg);
  assign alt_map = alt_map_reg;

endmodule

`default_nettype wire
