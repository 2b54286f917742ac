// ============================================================================
// kay_work_port.v
// One port's slot queue, group item and work output
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_work_port #(
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64,
    parameter COMMON_W    = 79,
    parameter LEVEL_W     = $clog2(SLOTS + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // Slot item from the request stage
    input  wire                   push_valid,
    input  wire [`KAY_SLOT_W-1:0] push_slot,
    input  wire [   COMMON_W-1:0] push_common,
    input  wire [MAX_MEMBERS-1:0] push_members,
    input  wire [MAX_MEMBERS-1:0] push_children,
    input  wire                   push_held,
    input  wire                   push_partial,
    // Slot table read for the queue head, data in the cycle after the grant
    output wire                   fetch_request,
    output wire [`KAY_SLOT_W-1:0] fetch_request_slot,
    input  wire                   fetch_grant,
    input  wire [   COMMON_W-1:0] table_data,
    // Group item from a served mark
    input  wire                   group_load,
    input  wire [   COMMON_W-1:0] group_common,
    input  wire [MAX_MEMBERS-1:0] group_members,
    output wire                   group_held,
    // Work item to the egress
    output wire                   work_valid,
    input  wire                   work_ready,
    output wire [`KAY_SLOT_W-1:0] work_slot,
    output wire [   COMMON_W-1:0] work_common,
    output wire [MAX_MEMBERS-1:0] work_members,
    output wire [MAX_MEMBERS-1:0] work_children,
    output wire                   work_held,
    output wire                   work_partial,
    output wire [    LEVEL_W-1:0] queue_level
);

  localparam MM = MAX_MEMBERS;
  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam MASK_W = 2 * MM + 2;

  // ==========================================================================
  // Slot queue and per-slot member masks
  // ==========================================================================
  // A slot is in the queue at most once, because completion hands the next
  // request of a slot over only after every copy of the last one is taken,
  // so SLOTS entries never fill. The request that follows a voided partial
  // is the exception, and LOAD keeps its ports apart from the partial's. A
  // queued push is registered first, to keep the counter of the queue off
  // the path from the mask read.

  wire                   queue_valid;
  wire                   queue_pop;
  wire [`KAY_SLOT_W-1:0] queue_slot;
  wire                   bypass;
  wire [     MASK_W-1:0] fetch_masks;
  reg                    late_valid_reg;
  reg  [`KAY_SLOT_W-1:0] late_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_valid_reg <= 1'b0;
    end else begin
      late_valid_reg <= push_valid && !bypass;
    end
  end

  always @(posedge clk) begin
    late_slot_reg <= push_slot;
  end

  // Always high by the bound above, checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  kay_fifo #(
      .WIDTH(`KAY_SLOT_W),
      .DEPTH(SLOTS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (late_valid_reg),
      .in_ready (queue_in_ready),
      .in_data  (late_slot_reg),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_slot),
      .count    (queue_level)
  );

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(MASK_W)
  ) u_masks (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(push_slot[SLOT_IDX_W-1:0]),
      .wr_data({push_partial, push_held, push_members, push_children}),
      .rd_en  (queue_pop),
      .rd_addr(queue_slot[SLOT_IDX_W-1:0]),
      .rd_data(fetch_masks)
  );

  // ==========================================================================
  // Head fetch and source choice
  // ==========================================================================
  // The head slot is fetched when the shared slot table grants a read: its
  // masks come from the RAM and its fields from the table in the next cycle,
  // and the fields are kept for as long as the fetch waits. A push that
  // finds the queue and the fetch empty goes straight to the output. Slot
  // and group items alternate while both wait.
  //
  // The partial bit comes from the mask RAM and not from the table, because
  // the table may already hold the fields of the request that followed a
  // voided partial when that partial reaches the head.

  reg fetch_valid_reg;
  reg fetch_fresh_reg;
  reg [COMMON_W-1:0] fetch_common_reg;
  reg [`KAY_SLOT_W-1:0] fetch_slot_reg;
  reg group_valid_reg;
  reg [COMMON_W-1:0] group_common_reg;
  reg [MM-1:0] group_members_reg;
  reg prefer_group_reg;
  reg work_valid_reg;

  // The source is chosen without work_ready, which arrives late from the
  // egress, so that ready only enables the work register.
  wire out_open = !work_valid_reg || work_ready;
  wire bypass_possible = push_valid && !late_valid_reg && !queue_valid && !fetch_valid_reg;
  wire slot_side = fetch_valid_reg || bypass_possible;
  wire group_first = group_valid_reg && (!slot_side || prefer_group_reg);
  wire fetch_first = !group_first && fetch_valid_reg;
  wire bypass_first = !group_first && bypass_possible;
  wire pick_group = out_open && group_first;
  wire take_fetch = out_open && fetch_first;

  assign bypass = out_open && bypass_first;
  wire [COMMON_W-1:0] fetch_common = fetch_fresh_reg ? table_data : fetch_common_reg;

  assign fetch_request      = queue_valid && !fetch_valid_reg;
  assign fetch_request_slot = queue_slot;
  assign queue_pop          = fetch_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg  <= 1'b0;
      fetch_fresh_reg  <= 1'b0;
      group_valid_reg  <= 1'b0;
      prefer_group_reg <= 1'b0;
    end else begin
      fetch_fresh_reg <= queue_pop;
      if (queue_pop) begin
        fetch_valid_reg <= 1'b1;
      end else if (take_fetch) begin
        fetch_valid_reg <= 1'b0;
      end

      if (group_load) begin
        group_valid_reg <= 1'b1;
      end else if (pick_group) begin
        group_valid_reg <= 1'b0;
      end

      if (pick_group && slot_side) begin
        prefer_group_reg <= 1'b0;
      end else if ((take_fetch || bypass) && group_valid_reg) begin
        prefer_group_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      fetch_slot_reg <= queue_slot;
    end
    if (fetch_fresh_reg) begin
      fetch_common_reg <= table_data;
    end
    if (group_load) begin
      group_common_reg  <= group_common;
      group_members_reg <= group_members;
    end
  end

  assign group_held = group_valid_reg;

  // ==========================================================================
  // Work item register
  // ==========================================================================

  reg  [`KAY_SLOT_W-1:0] work_slot_reg;
  reg  [   COMMON_W-1:0] work_common_reg;
  reg  [         MM-1:0] work_members_reg;
  reg  [         MM-1:0] work_children_reg;
  reg                    work_held_reg;
  reg                    work_partial_reg;

  reg  [`KAY_SLOT_W-1:0] work_slot_next;
  reg  [   COMMON_W-1:0] work_common_next;
  reg  [         MM-1:0] work_members_next;
  reg  [         MM-1:0] work_children_next;
  reg                    work_held_next;
  reg                    work_partial_next;

  wire                   work_load = out_open && (group_first || fetch_first || bypass_first);

  always @(*) begin
    if (group_first) begin
      work_slot_next     = {`KAY_SLOT_W{1'b0}};
      work_common_next   = group_common_reg;
      work_members_next  = group_members_reg;
      work_children_next = {MM{1'b0}};
      work_held_next     = 1'b0;
      work_partial_next  = 1'b0;
    end else if (fetch_first) begin
      work_slot_next     = fetch_slot_reg;
      work_common_next   = fetch_common;
      work_members_next  = fetch_masks[MM+:MM];
      work_children_next = fetch_masks[0+:MM];
      work_held_next     = fetch_masks[2*MM];
      work_partial_next  = fetch_masks[2*MM+1];
    end else begin
      work_slot_next     = push_slot;
      work_common_next   = push_common;
      work_members_next  = push_members;
      work_children_next = push_children;
      work_held_next     = push_held;
      work_partial_next  = push_partial;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      work_valid_reg <= 1'b0;
    end else if (out_open) begin
      work_valid_reg <= pick_group || take_fetch || bypass;
    end
  end

  always @(posedge clk) begin
    if (work_load) begin
      work_slot_reg     <= work_slot_next;
      work_common_reg   <= work_common_next;
      work_members_reg  <= work_members_next;
      work_children_reg <= work_children_next;
      work_held_reg     <= work_held_next;
      work_partial_reg  <= work_partial_next;
    end
  end

  assign work_valid    = work_valid_reg;
  assign work_slot     = work_slot_reg;
  assign work_common   = work_common_reg;
  assign work_members  = work_members_reg;
  assign work_children = work_children_reg;
  assign work_held     = work_held_reg;
  assign work_partial  = work_partial_reg;

endmodule

`default_nettype wire
