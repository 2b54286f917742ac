// ============================================================================
// kay_replicator.v
// Per-port work items and slot free after every copy
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_replicator #(
    parameter PORTS       = 8,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          rep_valid,
    output wire                          rep_ready,
    input  wire [       `KAY_SLOT_W-1:0] rep_slot,
    input  wire [      `KAY_ALLOC_W-1:0] rep_alloc,
    input  wire [       `KAY_WORK_W-1:0] rep_kind,
    input  wire [      `KAY_GROUP_W-1:0] rep_group,
    input  wire [      `KAY_CHUNK_W-1:0] rep_chunk,
    input  wire [      `KAY_COUNT_W-1:0] rep_count,
    input  wire [                   1:0] rep_out_fmt,
    input  wire [      `KAY_SCALE_W-1:0] rep_out_scale,
    input  wire                          rep_sat_policy,
    input  wire [                   7:0] rep_flags,
    input  wire [       MAX_MEMBERS-1:0] rep_members,
    input  wire                          rep_wr_valid,
    input  wire [      `KAY_GROUP_W-1:0] rep_wr_group,
    input  wire [ PORTS*MAX_MEMBERS-1:0] rep_wr_port_members,
    input  wire [       MAX_MEMBERS-1:0] rep_wr_children,
    input  wire [       `KAY_PORT_W-1:0] rep_wr_parent_port,
    input  wire [                   1:0] rep_wr_role,
    input  wire [      `KAY_GROUP_W-1:0] rep_wr_uplink_group,
    input  wire [       `KAY_RANK_W-1:0] rep_wr_uplink_rank,
    input  wire [      `KAY_EPOCH_W-1:0] rep_wr_epoch,
    input  wire                          status_valid,
    input  wire [      `KAY_GROUP_W-1:0] status_group,
    input  wire [                   7:0] status_flags,
    output wire [       `KAY_GROUPS-1:0] status_pending,
    input  wire                          dec_valid,
    input  wire [       `KAY_PORT_W-1:0] dec_port,
    input  wire [     `KAY_REASON_W-1:0] dec_outcome,
    input  wire [      `KAY_GROUP_W-1:0] dec_group,
    input  wire                          dec_credited,
    output wire [             PORTS-1:0] work_valid,
    input  wire [             PORTS-1:0] work_ready,
    output wire [ PORTS*`KAY_SLOT_W-1:0] work_slot,
    output wire [ PORTS*`KAY_WORK_W-1:0] work_kind,
    output wire [PORTS*`KAY_GROUP_W-1:0] work_group,
    output wire [PORTS*`KAY_CHUNK_W-1:0] work_chunk,
    output wire [PORTS*`KAY_COUNT_W-1:0] work_count,
    output wire [           PORTS*2-1:0] work_out_fmt,
    output wire [PORTS*`KAY_SCALE_W-1:0] work_out_scale,
    output wire [             PORTS-1:0] work_sat_policy,
    output wire [           PORTS*8-1:0] work_flags,
    output wire [ PORTS*MAX_MEMBERS-1:0] work_members,
    output wire [ PORTS*MAX_MEMBERS-1:0] work_children,
    output wire [PORTS*`KAY_EPOCH_W-1:0] work_epoch,
    output wire [PORTS*`KAY_GROUP_W-1:0] work_uplink_group,
    output wire [ PORTS*`KAY_RANK_W-1:0] work_uplink_rank,
    input  wire [             PORTS-1:0] copy_taken_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] copy_taken_slot,
    input  wire [             PORTS-1:0] copy_taken_ecc,
    output wire                          copied_valid,
    output wire [       `KAY_SLOT_W-1:0] copied_slot,
    output wire                          copied_ecc
);

  localparam MM = MAX_MEMBERS;
  localparam TREE_W = `KAY_EPOCH_W + `KAY_GROUP_W + `KAY_RANK_W;
  localparam MASK_W = TREE_W + PORTS * MM + MM;
  localparam KIND_W = `KAY_WORK_W;
  localparam GROUPS = `KAY_GROUPS;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam WORK_DEPTH = 4;
  localparam COUNT_W = $clog2(WORK_DEPTH + 1);
  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // A push lands one cycle after the request is taken, so the request waits
  // until every work queue has room for two. A group busy item leaves room
  // for a completion request after it, so it never holds one back.
  localparam [COUNT_W-1:0] ROOM_LIMIT = WORK_DEPTH - 2;
  localparam [COUNT_W-1:0] BUSY_LIMIT = WORK_DEPTH - 3;

  // Work item fields shared by every port, then members and children
  localparam COMMON_W = `KAY_SLOT_W + KIND_W + `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_COUNT_W + 2
      + `KAY_SCALE_W + 1 + 8;
  localparam ITEM_W = COMMON_W + TREE_W + 2 * MM;
  localparam AFTER_GROUP_W = COMMON_W - `KAY_SLOT_W - KIND_W - GROUP_W;

  // Group marks are searched in blocks of 16
  localparam BLOCK = 16;
  localparam BLOCKS = GROUPS / BLOCK;

  // Interim: tree fields and status items are taken but not yet used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, rep_alloc, rep_members, rep_wr_parent_port, rep_wr_role,
      status_valid, status_group, status_flags};
  /* verilator lint_on UNUSEDSIGNAL */

  assign status_pending = {GROUPS{1'b0}};

  // ==========================================================================
  // Member mask copy
  // ==========================================================================

  // The completion requests and the group busy items share the read port
  wire               take;
  wire               busy_go;
  wire [GROUP_W-1:0] busy_group;
  wire [ MASK_W-1:0] mask_word;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(MASK_W)
  ) u_masks (
      .clk(clk),
      .wr_en(rep_wr_valid),
      .wr_addr(rep_wr_group),
      .wr_data({
        rep_wr_epoch, rep_wr_uplink_group, rep_wr_uplink_rank, rep_wr_children, rep_wr_port_members
      }),
      .rd_en(take || busy_go),
      .rd_addr(busy_go ? busy_group : rep_group),
      .rd_data(mask_word)
  );

  // ==========================================================================
  // Request stage, held while the masks are read
  // ==========================================================================

  reg                    stage_valid_reg;
  reg [ `KAY_SLOT_W-1:0] stage_slot_reg;
  reg [ `KAY_WORK_W-1:0] stage_kind_reg;
  reg [`KAY_GROUP_W-1:0] stage_group_reg;
  reg [`KAY_CHUNK_W-1:0] stage_chunk_reg;
  reg [`KAY_COUNT_W-1:0] stage_count_reg;
  reg [             1:0] stage_out_fmt_reg;
  reg [`KAY_SCALE_W-1:0] stage_out_scale_reg;
  reg                    stage_sat_policy_reg;
  reg [             7:0] stage_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      stage_slot_reg       <= rep_slot;
      stage_kind_reg       <= rep_kind;
      stage_group_reg      <= rep_group;
      stage_chunk_reg      <= rep_chunk;
      stage_count_reg      <= rep_count;
      stage_out_fmt_reg    <= rep_out_fmt;
      stage_out_scale_reg  <= rep_out_scale;
      stage_sat_policy_reg <= rep_sat_policy;
      stage_flags_reg      <= rep_flags;
    end
  end

  wire [COMMON_W-1:0] stage_common = {
    stage_slot_reg,
    stage_kind_reg,
    stage_group_reg,
    stage_chunk_reg,
    stage_count_reg,
    stage_out_fmt_reg,
    stage_out_scale_reg,
    stage_sat_policy_reg,
    stage_flags_reg
  };

  wire [MM-1:0] stage_children = mask_word[PORTS*MM+:MM];
  wire [TREE_W-1:0] stage_tree = mask_word[PORTS*MM+MM+:TREE_W];

  // ==========================================================================
  // Group busy marks
  // ==========================================================================
  // A refusal that held no NACK credit marks its group on its port. A mark set
  // in the cycle it is served stays set, so the refusal gets a later NACK.

  wire                      defer = dec_valid && !dec_credited
      && ((dec_outcome == `KAY_RSN_BUSY) || (dec_outcome == `KAY_RSN_DRAINING));

  reg [PORTS*GROUPS-1:0] mark_reg;
  reg [PORTS-1:0] cand_valid_reg;
  reg [PORTS*GROUP_W-1:0] cand_group_reg;
  reg [PORTS*GROUP_W-1:0] pointer_reg;
  reg [PORTS-1:0] served_reg;

  wire [PORTS-1:0] busy_grant;
  wire [PORTS-1:0] served = busy_grant & {PORTS{busy_go}};
  wire [GROUPS-1:0] defer_group_hot;
  wire [PORTS*GROUPS-1:0] mark_set;
  wire [PORTS*GROUPS-1:0] mark_clear;
  wire [PORTS-1:0] cand_found;
  wire [PORTS*GROUP_W-1:0] cand_index;

  // Lowest set bit of a 16-bit block
  function [3:0] first_set;
    input [BLOCK-1:0] bits;
    integer k;
    begin
      first_set = 4'd0;
      for (k = BLOCK - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          first_set = k[3:0];
        end
      end
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_defer
      localparam [31:0] GROUP_VALUE = g;
      assign defer_group_hot[g] = (dec_group == GROUP_VALUE[GROUP_W-1:0]);
    end
  endgenerate

  genvar m;
  generate
    for (m = 0; m < PORTS; m = m + 1) begin : g_mark
      localparam [31:0] PORT_VALUE = m;

      wire [ GROUPS-1:0] marks = mark_reg[m*GROUPS+:GROUPS];
      wire [GROUP_W-1:0] pointer = pointer_reg[m*GROUP_W+:GROUP_W];
      wire [GROUP_W-1:0] cand_group = cand_group_reg[m*GROUP_W+:GROUP_W];
      wire               defer_here = defer && (dec_port == PORT_VALUE[`KAY_PORT_W-1:0]);

      // Set from the decision bus, cleared when the candidate is served
      genvar b;
      for (b = 0; b < GROUPS; b = b + 1) begin : g_bit
        localparam [31:0] BIT_VALUE = b;
        assign mark_set[m*GROUPS+b]   = defer_here && defer_group_hot[b];
        assign mark_clear[m*GROUPS+b] = served[m] && (cand_group == BIT_VALUE[GROUP_W-1:0]);
      end

      // First mark at or after the pointer, two-level search
      wire [  GROUPS-1:0] ahead = marks & ({GROUPS{1'b1}} << pointer);
      wire [  BLOCKS-1:0] block_any;
      wire [BLOCKS*4-1:0] block_first;

      for (b = 0; b < BLOCKS; b = b + 1) begin : g_block
        assign block_any[b] = |ahead[b*BLOCK+:BLOCK];
        assign block_first[b*4+:4] = first_set(ahead[b*BLOCK+:BLOCK]);
      end

      wire [3:0] high = first_set(block_any);

      assign cand_found[m] = |block_any;
      assign cand_index[m*GROUP_W+:GROUP_W] = {high, block_first[high*4+:4]};
    end
  endgenerate

  // The candidate lags the marks by one cycle, so a port just served sits
  // out the next cycle. A search that finds nothing ahead restarts at zero.
  integer mark_port;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_reg       <= {(PORTS * GROUPS) {1'b0}};
      cand_valid_reg <= {PORTS{1'b0}};
      pointer_reg    <= {(PORTS * GROUP_W) {1'b0}};
      served_reg     <= {PORTS{1'b0}};
    end else begin
      mark_reg       <= (mark_reg & ~mark_clear) | mark_set;
      cand_valid_reg <= cand_found;
      served_reg     <= served;
      for (mark_port = 0; mark_port < PORTS; mark_port = mark_port + 1) begin
        if (served[mark_port]) begin
          pointer_reg[mark_port*GROUP_W+:GROUP_W] <=
              cand_group_reg[mark_port*GROUP_W+:GROUP_W] + 1'b1;
        end else if (!cand_found[mark_port]) begin
          pointer_reg[mark_port*GROUP_W+:GROUP_W] <= {GROUP_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    cand_group_reg <= cand_index;
  end

  // ==========================================================================
  // Read port turns
  // ==========================================================================
  // Completion requests and group busy items take turns on the mask read
  // while both wait. A busy item also waits out a completion push, which the
  // queue count does not show yet.

  wire [PORTS-1:0] queue_room;
  wire [PORTS-1:0] busy_room;
  wire [PORTS-1:0] busy_request = cand_valid_reg & ~served_reg & busy_room
      & {PORTS{!stage_valid_reg}};
  wire busy_want = |busy_request;
  reg busy_turn_reg;
  reg [GROUP_W-1:0] busy_pick;
  integer pick_port;

  kay_rr_arb #(
      .N(PORTS)
  ) u_busy_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(busy_request),
      .advance(busy_go),
      .grant  (busy_grant)
  );

  always @(*) begin
    busy_pick = {GROUP_W{1'b0}};
    for (pick_port = 0; pick_port < PORTS; pick_port = pick_port + 1) begin
      busy_pick = busy_pick
          | ({GROUP_W{busy_grant[pick_port]}} & cand_group_reg[pick_port*GROUP_W+:GROUP_W]);
    end
  end

  assign busy_group = busy_pick;
  assign rep_ready  = (&queue_room) && !(busy_want && busy_turn_reg);
  assign take       = rep_valid && rep_ready;
  assign busy_go    = busy_want && !(rep_valid && !busy_turn_reg);

  reg               busy_stage_valid_reg;
  reg [  PORTS-1:0] busy_stage_port_reg;
  reg [GROUP_W-1:0] busy_stage_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_turn_reg        <= 1'b0;
      busy_stage_valid_reg <= 1'b0;
    end else begin
      if (take) begin
        busy_turn_reg <= 1'b1;
      end else if (busy_go) begin
        busy_turn_reg <= 1'b0;
      end
      busy_stage_valid_reg <= busy_go;
    end
  end

  always @(posedge clk) begin
    if (busy_go) begin
      busy_stage_port_reg  <= busy_grant;
      busy_stage_group_reg <= busy_group;
    end
  end

  // A group busy item names only its group and members
  wire [COMMON_W-1:0] busy_common = {
    {`KAY_SLOT_W{1'b0}}, `KAY_WORK_GROUP_BUSY, busy_stage_group_reg, {AFTER_GROUP_W{1'b0}}
  };

  // ==========================================================================
  // Work queues, one per port
  // ==========================================================================

  wire [PORTS-1:0] has_members;
  wire [PORTS-1:0] push_valid;

  // Always high because of the room rule, checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PORTS-1:0] push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [     MM-1:0] port_members = mask_word[p*MM+:MM];
      wire [ ITEM_W-1:0] item;
      wire [COUNT_W-1:0] count;

      assign has_members[p] = |port_members;
      assign push_valid[p] = (stage_valid_reg || (busy_stage_valid_reg && busy_stage_port_reg[p]))
          && has_members[p];

      kay_fifo #(
          .WIDTH(ITEM_W),
          .DEPTH(WORK_DEPTH)
      ) u_work (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(push_valid[p]),
          .in_ready(push_ready[p]),
          .in_data  (busy_stage_valid_reg ? {busy_common, stage_tree, port_members, {MM{1'b0}}} :
              {stage_common, stage_tree, port_members, stage_children & port_members}),
          .out_valid(work_valid[p]),
          .out_ready(work_ready[p]),
          .out_data(item),
          .count(count)
      );

      assign queue_room[p] = (count <= ROOM_LIMIT);
      assign busy_room[p] = (count <= BUSY_LIMIT);

      assign {
        work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W],
        work_kind[p*KIND_W+:KIND_W],
        work_group[p*`KAY_GROUP_W+:`KAY_GROUP_W],
        work_chunk[p*`KAY_CHUNK_W+:`KAY_CHUNK_W],
        work_count[p*`KAY_COUNT_W+:`KAY_COUNT_W],
        work_out_fmt[p*2+:2],
        work_out_scale[p*`KAY_SCALE_W+:`KAY_SCALE_W],
        work_sat_policy[p],
        work_flags[p*8+:8],
        work_epoch[p*`KAY_EPOCH_W+:`KAY_EPOCH_W],
        work_uplink_group[p*`KAY_GROUP_W+:`KAY_GROUP_W],
        work_uplink_rank[p*`KAY_RANK_W+:`KAY_RANK_W],
        work_members[p*MM+:MM],
        work_children[p*MM+:MM]
      } = item;

    end
  endgenerate

  // ==========================================================================
  // Per-slot copy tracking
  // ==========================================================================
  // pending holds, per slot, the ports that still owe a copy_taken. A slot
  // whose ports have all reported is announced as copied.

  reg     [      SLOTS-1:0] busy_reg;
  reg     [      SLOTS-1:0] busy_next;
  reg     [SLOTS*PORTS-1:0] pending_reg;
  reg     [SLOTS*PORTS-1:0] pending_next;
  reg     [      SLOTS-1:0] ecc_reg;
  reg     [      SLOTS-1:0] ecc_next;
  reg     [SLOTS*PORTS-1:0] taken;
  reg     [SLOTS*PORTS-1:0] taken_ecc;
  wire    [ SLOT_IDX_W-1:0] stage_index = stage_slot_reg[SLOT_IDX_W-1:0];
  wire    [      SLOTS-1:0] copied_request;
  wire    [      SLOTS-1:0] copied_grant;
  wire                      copied_load = |copied_request;
  integer                   slot;
  integer                   port;

  // Copy reports, decoded per slot
  always @(*) begin
    taken     = {(SLOTS * PORTS) {1'b0}};
    taken_ecc = {(SLOTS * PORTS) {1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        taken[slot*PORTS+port] = copy_taken_valid[port]
            && (copy_taken_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W] == slot[`KAY_SLOT_W-1:0]);
        taken_ecc[slot*PORTS+port] = taken[slot*PORTS+port] && copy_taken_ecc[port];
      end
    end
  end

  always @(*) begin
    pending_next = pending_reg & ~taken;
    busy_next    = busy_reg & ~copied_grant;
    ecc_next     = ecc_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      ecc_next[slot] = ecc_reg[slot] | (|taken_ecc[slot*PORTS+:PORTS]);
    end
    if (stage_valid_reg) begin
      pending_next[stage_index*PORTS+:PORTS] = has_members;
      busy_next[stage_index]                 = 1'b1;
      ecc_next[stage_index]                  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= {SLOTS{1'b0}};
      pending_reg <= {(SLOTS * PORTS) {1'b0}};
    end else begin
      busy_reg    <= busy_next;
      pending_reg <= pending_next;
    end
  end

  always @(posedge clk) begin
    ecc_reg <= ecc_next;
  end

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      assign copied_request[s] = busy_reg[s] && !(|pending_reg[s*PORTS+:PORTS]);
    end
  endgenerate

  // ==========================================================================
  // Copied report to completion
  // ==========================================================================

  reg                   copied_valid_reg;
  reg [`KAY_SLOT_W-1:0] copied_slot_reg;
  reg [`KAY_SLOT_W-1:0] copied_slot_next;
  reg                   copied_ecc_reg;
  reg                   copied_ecc_next;

  kay_rr_arb #(
      .N(SLOTS)
  ) u_copied_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(copied_request),
      .advance(copied_load),
      .grant  (copied_grant)
  );

  // One-hot grant to slot fields
  always @(*) begin
    copied_slot_next = {`KAY_SLOT_W{1'b0}};
    copied_ecc_next  = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (copied_grant[slot]) begin
        copied_slot_next = copied_slot_next | slot[`KAY_SLOT_W-1:0];
        copied_ecc_next  = copied_ecc_next | ecc_reg[slot];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copied_valid_reg <= 1'b0;
    end else begin
      copied_valid_reg <= copied_load;
    end
  end

  always @(posedge clk) begin
    if (copied_load) begin
      copied_slot_reg <= copied_slot_next;
      copied_ecc_reg  <= copied_ecc_next;
    end
  end

  assign copied_valid = copied_valid_reg;
  assign copied_slot  = copied_slot_reg;
  assign copied_ecc   = copied_ecc_reg;

endmodule

`default_nettype wire
