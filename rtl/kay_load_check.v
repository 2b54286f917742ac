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
    input wire [`KAY_TIMEOUT_W-1:0] stage_timeout,
    input wire [`KAY_TIMEOUT_W-1:0] stage_ptimeout,
    input wire [  `KAY_RETRY_W-1:0] stage_retries,
    input wire                      uplink_taken,
    input wire                      status_busy,

    // Valid from the cycle after the check
    output wire                      context_fault,
    output wire [`KAY_MEMBERS_W-1:0] member_count
);

  localparam MM = MAX_MEMBERS;

  localparam [63:0] MEMBER_RANGE = (MM >= 64) ? {64{1'b1}} : ((64'd1 << MM) - 64'd1);
  localparam [31:0] SLOTS_WORD = SLOTS;
  localparam [31:0] PORTS_WORD = PORTS;
  localparam [`KAY_QUOTA_W-1:0] QUOTA_MAX = SLOTS_WORD[`KAY_QUOTA_W-1:0];
  localparam [`KAY_QUOTA_W-1:0] QUOTA_PAIR = 2;
  localparam [`KAY_PORT_W:0] PORT_LIMIT = PORTS_WORD[`KAY_PORT_W:0];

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

  always @(posedge clk) begin
    if (check) begin
      field_fault_reg <= in_fmt_fault || out_fmt_fault || reduce_fault || quota_fault ||
          exact_fault || member_fault || role_fault || uplink_fault || root_fault || status_busy;
      collective_fault_reg <= coll_fault || strided_tree_fault || strided_rank_fault ||
          gather_reduce_fault;
      overlap_reg <= |mask_twice;
      union_reg <= mask_union;
      partial_count_reg <= byte_counts;
    end
  end

  assign context_fault = field_fault_reg || collective_fault_reg || overlap_reg ||
      (union_reg != stage_members);

endmodule

`default_nettype wire
