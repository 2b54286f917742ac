// ============================================================================
// kay_work_port_props.sv
// Work port loss, duplication and order properties
// ============================================================================

`include "kay_defs.vh"

module kay_work_port_props #(
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64,
    parameter int COMMON_W    = 79
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic [`KAY_SLOT_W-1:0] push_slot,
    input logic [   COMMON_W-1:0] push_common,
    input logic [MAX_MEMBERS-1:0] push_members,
    input logic [MAX_MEMBERS-1:0] push_children,
    input logic                   push_held,
    input logic                   push_partial,
    input logic                   group_load,
    input logic [   COMMON_W-1:0] group_common,
    input logic [MAX_MEMBERS-1:0] group_members,
    input logic                   late_valid_reg,
    input logic [`KAY_SLOT_W-1:0] late_slot_reg,
    input logic                   queue_pop,
    input logic [`KAY_SLOT_W-1:0] queue_slot,
    input logic                   pick_group,
    input logic                   take_fetch,
    input logic                   bypass,
    input logic                   work_valid,
    input logic                   work_ready,
    input logic [`KAY_SLOT_W-1:0] work_slot,
    input logic [   COMMON_W-1:0] work_common,
    input logic [MAX_MEMBERS-1:0] work_members,
    input logic [MAX_MEMBERS-1:0] work_children,
    input logic                   work_held,
    input logic                   work_partial,
    input logic [  $clog2(SLOTS+1)-1:0] queue_level
);

  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int MM = MAX_MEMBERS;
  localparam int TAKES_W = $clog2(SLOTS + 1);

  wire taken = work_valid && work_ready;

  // Source of the held work item
  logic from_group_reg;

  always_ff @(posedge clk) begin
    if (pick_group) begin
      from_group_reg <= 1'b1;
    end else if (take_fetch || bypass) begin
      from_group_reg <= 1'b0;
    end
  end

  wire slot_taken = taken && !from_group_reg;
  wire group_taken = taken && from_group_reg;

  // ==========================================================================
  // Tracked slot
  // ==========================================================================
  // One slot number is followed from its push to the take of its item. The
  // proof starts the register at any value, the simulation picks it at
  // random in reset.

  logic [SLOT_W-1:0] slot_reg;

  always_ff @(posedge clk) begin
`ifndef FORMAL
    if (!rst_n) begin
      slot_reg <= SLOT_W'($urandom_range(SLOTS - 1));
    end
`else
    slot_reg <= slot_reg;
`endif
  end

  wire pushed_here = push_valid && (push_slot == slot_reg);
  wire taken_here = slot_taken && (work_slot == slot_reg);

  logic                 pending_reg;
  logic                 queued_reg;
  logic [ COMMON_W-1:0] common_reg;
  logic [       MM-1:0] members_reg;
  logic [       MM-1:0] children_reg;
  logic                 held_reg;
  logic                 partial_reg;
  logic [  TAKES_W-1:0] in_flight_reg;
  logic [  TAKES_W-1:0] ahead_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      queued_reg  <= 1'b0;
    end else begin
      if (pushed_here) begin
        pending_reg <= 1'b1;
      end else if (taken_here) begin
        pending_reg <= 1'b0;
      end
      if (late_valid_reg && (late_slot_reg == slot_reg)) begin
        queued_reg <= 1'b1;
      end else if (queue_pop && (queue_slot == slot_reg)) begin
        queued_reg <= 1'b0;
      end
    end
  end

  // Slot items pushed and not yet taken, and those ahead of the tracked one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + TAKES_W'(push_valid) - TAKES_W'(slot_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (pushed_here) begin
      common_reg   <= push_common;
      members_reg  <= push_members;
      children_reg <= push_children;
      held_reg     <= push_held;
      partial_reg  <= push_partial;
      ahead_reg    <= in_flight_reg - TAKES_W'(slot_taken);
    end else if (slot_taken && (ahead_reg != '0)) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // ==========================================================================
  // Group items
  // ==========================================================================
  // A group item can be loaded while the previous one waits in the work
  // register, so two are followed, oldest first.

  logic [         1:0] group_count_reg;
  logic [COMMON_W-1:0] first_common_reg;
  logic [      MM-1:0] first_members_reg;
  logic [         1:0] first_takes_reg;
  logic [COMMON_W-1:0] second_common_reg;
  logic [      MM-1:0] second_members_reg;
  logic [         1:0] second_takes_reg;

  wire [1:0] group_count_left = group_count_reg - 2'(group_taken);

  function automatic logic [1:0] count_up(input logic [1:0] takes);
    return (takes == 2'd3) ? takes : takes + 2'(taken);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count_reg <= '0;
    end else begin
      group_count_reg <= group_count_left + 2'(group_load);
    end
  end

  always_ff @(posedge clk) begin
    first_takes_reg  <= count_up(first_takes_reg);
    second_takes_reg <= count_up(second_takes_reg);
    if (group_taken) begin
      first_common_reg  <= second_common_reg;
      first_members_reg <= second_members_reg;
      first_takes_reg   <= count_up(second_takes_reg);
    end
    if (group_load && (group_count_left == '0)) begin
      first_common_reg  <= group_common;
      first_members_reg <= group_members;
      first_takes_reg   <= '0;
    end
    if (group_load && (group_count_left != '0)) begin
      second_common_reg  <= group_common;
      second_members_reg <= group_members;
      second_takes_reg   <= '0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_queue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(late_valid_reg && (late_slot_reg == slot_reg) && queued_reg))
  else $error("%m: slot %0d queued twice", slot_reg);

  a_slot_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) !taken_here || pending_reg)
  else $error("%m: slot %0d item taken without a push", slot_reg);

  // The shared slot table may hold the fields of the request that passed a
  // voided partial by the time the partial is fetched, so a partial's fields
  // are left to the harness, whose table is written by this port alone
  a_slot_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      !taken_here || ((partial_reg || (work_common == common_reg)) &&
      (work_members == members_reg) &&
      (work_children == children_reg) && (work_held == held_reg) &&
      (work_partial == partial_reg)))
  else $error("%m: slot %0d item differs from its push", slot_reg);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pending_reg && slot_taken) || (taken_here == (ahead_reg == '0)))
  else $error("%m: slot %0d taken out of push order, %0d ahead", slot_reg, ahead_reg);

  a_group_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (group_count_reg <= 2'd2) && (!group_taken || (group_count_reg != '0)))
  else $error("%m: group item taken without a load");

  a_group_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      !group_taken || ((work_common == first_common_reg) &&
      (work_members == first_members_reg) && (work_children == '0) && !work_held &&
      !work_partial))
  else $error("%m: group item differs from its load");

  // The held item, one slot item and then the group item
  a_group_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (group_count_reg == '0) || (first_takes_reg < 2'd3))
  else $error("%m: group item passed by %0d items", first_takes_reg);

`ifndef FORMAL
  // The level proof states it with a bound on the fetch grant in its harness
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level < SLOTS)
  else $error("%m: work queue holds all %0d slots", SLOTS);
`endif

endmodule

bind kay_work_port kay_work_port_props #(
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS),
    .COMMON_W   (COMMON_W)
) u_work_port_props (.*);
