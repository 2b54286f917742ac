// ============================================================================
// kay_work_port_formal.sv
// Proof harness for one work port
// ============================================================================

`include "kay_defs.vh"

module kay_work_port_formal #(
    parameter int SLOTS       = 4,
    parameter int MAX_MEMBERS = 2,
    parameter int COMMON_W    = 3
) (
    input logic                   clk,
    input logic                   reset_again,
    input logic                   push_valid,
    input logic [`KAY_SLOT_W-1:0] push_slot,
    input logic [   COMMON_W-1:0] push_common,
    input logic [MAX_MEMBERS-1:0] push_members,
    input logic [MAX_MEMBERS-1:0] push_children,
    input logic                   fetch_grant,
    input logic [   COMMON_W-1:0] table_noise,
    input logic                   group_load,
    input logic [   COMMON_W-1:0] group_common,
    input logic [MAX_MEMBERS-1:0] group_members,
    input logic                   work_ready
);

  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int MM = MAX_MEMBERS;
  localparam int LEVEL_W = $clog2(SLOTS + 1);
  localparam int INDEX_W = $clog2(SLOTS);

  logic                rst_n = 1'b0;
  logic                fetch_request;
  logic [  SLOT_W-1:0] fetch_request_slot;
  logic [COMMON_W-1:0] table_data;
  logic                group_held;
  logic                work_valid;
  logic [  SLOT_W-1:0] work_slot;
  logic [COMMON_W-1:0] work_common;
  logic [      MM-1:0] work_members;
  logic [      MM-1:0] work_children;
  logic [ LEVEL_W-1:0] queue_level;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_work_port #(
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS),
      .COMMON_W   (COMMON_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_valid        (push_valid),
      .push_slot         (push_slot),
      .push_common       (push_common),
      .push_members      (push_members),
      .push_children     (push_children),
      .fetch_request     (fetch_request),
      .fetch_request_slot(fetch_request_slot),
      .fetch_grant       (fetch_grant),
      .table_data        (table_data),
      .group_load        (group_load),
      .group_common      (group_common),
      .group_members     (group_members),
      .group_held        (group_held),
      .work_valid        (work_valid),
      .work_ready        (work_ready),
      .work_slot         (work_slot),
      .work_common       (work_common),
      .work_members      (work_members),
      .work_children     (work_children),
      .queue_level       (queue_level)
  );

  // ==========================================================================
  // Slot table
  // ==========================================================================
  // Written at the push and read by a granted fetch, with the data in the
  // next cycle. Other cycles show any value.

  logic [COMMON_W-1:0] table_reg[SLOTS];
  logic [COMMON_W-1:0] table_read_reg;
  logic                table_fresh_reg;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      table_reg[push_slot[INDEX_W-1:0]] <= push_common;
    end
    table_read_reg  <= table_reg[fetch_request_slot[INDEX_W-1:0]];
    table_fresh_reg <= fetch_grant;
  end

  assign table_data = table_fresh_reg ? table_read_reg : table_noise;

  // ==========================================================================
  // Slots in flight
  // ==========================================================================
  // A slot is pushed again only after the egress took its item.

  logic [SLOTS-1:0] outstanding_reg;

  wire item_taken = work_valid && work_ready && !u_dut.u_work_port_props.from_group_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (push_valid && (push_slot == slot)) begin
          outstanding_reg[slot] <= 1'b1;
        end else if (item_taken && (work_slot == slot)) begin
          outstanding_reg[slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  always_comb begin
    assume (u_dut.u_work_port_props.slot_reg < SLOTS);
    if (push_valid) begin
      assume (push_slot < SLOTS);
      assume (!outstanding_reg[push_slot[INDEX_W-1:0]]);
    end
    if (fetch_grant) begin
      assume (fetch_request);
    end
    if (group_load) begin
      assume (!group_held);
    end
  end

`ifdef LIVE
  // ==========================================================================
  // Service
  // ==========================================================================
  // The egress takes a waiting item and the slot table grants a waiting
  // fetch within SERVICE_WAIT cycles. Every slot in flight and every group
  // item is then taken within ITEM_WAIT cycles of the last take.

  localparam int SERVICE_WAIT = 2;
  localparam int ITEM_WAIT = 6;

  logic [3:0] ready_wait_reg;
  logic [3:0] grant_wait_reg;
  logic [3:0] item_wait_reg;

  wire work_pending = (|outstanding_reg) || group_held ||
      (work_valid && u_dut.u_work_port_props.from_group_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_wait_reg <= '0;
      grant_wait_reg <= '0;
      item_wait_reg  <= '0;
    end else begin
      ready_wait_reg <= (work_valid && !work_ready) ? ready_wait_reg + 1'b1 : '0;
      grant_wait_reg <= (fetch_request && !fetch_grant) ? grant_wait_reg + 1'b1 : '0;
      item_wait_reg  <= (work_pending && !(work_valid && work_ready)) ?
          item_wait_reg + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (ready_wait_reg < SERVICE_WAIT);
      assume (grant_wait_reg < SERVICE_WAIT);
      assert (item_wait_reg < ITEM_WAIT);
    end
  end
`endif

endmodule
