// ============================================================================
// kay_bank_sched_checker.sv
// Assertions for kay_bank_sched at the bank inputs
// ============================================================================

`include "kay_defs.vh"

module kay_bank_sched_checker #(
    parameter int PORTS  = 8,
    parameter int LANES  = 128,
    parameter int SLOTS  = 64,
    parameter int RPB    = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter int ADDR_W = $clog2(SLOTS * RPB),
    parameter int OP_W   = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [         `KAY_PORT_W-1:0] phase,
    input logic [               PORTS-1:0] pb_rd_en,
    input logic [PORTS*`KAY_PB_BLOCKS-1:0] pb_free_mask,
    input logic [               PORTS-1:0] op_valid,
    input logic [   PORTS*`KAY_SLOT_W-1:0] op_slot,
    input logic [    PORTS*`KAY_ROW_W-1:0] op_row,
    input logic [        PORTS*ADDR_W-1:0] op_addr,
    input logic [               PORTS-1:0] retire_valid,
    input logic [               PORTS-1:0] lane_op_valid,
    input logic [          PORTS*OP_W-1:0] lane_op,
    input logic [          PORTS*OP_W-1:0] bank_op
);

  // Buffer read, upcast and rotator
  localparam int ISSUE_LEAD = 2 + `KAY_UPCAST_LAT;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Cycles out of reset, up to the issue lead. A reset inside the lead
  // clears the pipeline behind a read, so its op never comes.
  int run_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) run_cycles <= 0;
    else if (run_cycles < ISSUE_LEAD) run_cycles <= run_cycles + 1;
  end

  // The rotation needs a phase that steps by one every cycle
  a_phase_range :
  assert property (phase < PORTS)
  else $error("%m: phase %0d out of range", phase);

  a_phase_step :
  assert property ($past(rst_n) |-> phase == (($past(phase) == PORTS - 1) ? 0 : $past(phase) + 1))
  else $error("%m: phase went from %0d to %0d", $past(phase), phase);

  a_control_known :
  assert property (!$isunknown({pb_rd_en, pb_free_mask, op_valid, retire_valid}))
  else $error("%m: lane control unknown");

  // The rotator passes one op per lane per cycle, so none is lost or doubled
  a_rotator_count :
  assert property ($past(rst_n) |-> $countones(op_valid) == $past($countones(lane_op_valid)))
  else $error("%m: an op was lost or doubled in the rotator");

  for (genvar lane = 0; lane < PORTS; lane++) begin : g_lane
    // Lane p drives bank (p + phase) mod PORTS at the bank input
    a_rotator_route :
    assert property ($past(rst_n) |-> op_valid[(lane+phase)%PORTS] == $past(lane_op_valid[lane]) &&
                     (!op_valid[(lane+phase)%PORTS] ||
                      bank_op[((lane+phase)%PORTS)*OP_W+:OP_W] == $past(lane_op[lane*OP_W+:OP_W])))
    else $error("%m: op of lane %0d not passed to bank %0d", lane, (lane + phase) % PORTS);

    // Every chosen row reaches its bank a fixed number of cycles later,
    // whatever its format
    a_issue_lead :
    assert property (run_cycles == ISSUE_LEAD |->
                     op_valid[(lane+phase)%PORTS] == $past(pb_rd_en[lane], ISSUE_LEAD))
    else $error("%m: lane %0d read a row and issued no op, or issued one without a read", lane);
  end

  for (genvar bank = 0; bank < PORTS; bank++) begin : g_bank
    wire [`KAY_SLOT_W-1:0] slot = op_slot[bank*`KAY_SLOT_W+:`KAY_SLOT_W];
    wire [ `KAY_ROW_W-1:0] row = op_row[bank*`KAY_ROW_W+:`KAY_ROW_W];
    wire [     ADDR_W-1:0] addr = op_addr[bank*ADDR_W+:ADDR_W];

    // Row r of a chunk lives in bank r mod PORTS at slot * RPB + r div PORTS
    a_row_bank :
    assert property (op_valid[bank] |-> row % PORTS == bank)
    else $error("%m: row %0d reached bank %0d", row, bank);

    a_row_addr :
    assert property (op_valid[bank] |-> addr == slot * RPB + row / PORTS)
    else $error("%m: row %0d of slot %0d at bank row %0d", row, slot, addr);

    // Blocking keeps ops to one bank row at least three cycles apart. The
    // history is taken from the port slice and not from addr, because the
    // copies of a generate-local net share one $past register in Verilator
    // 5.052, which holds the value of bank 0.
    a_blocked_1 :
    assert property (op_valid[bank] && $past(op_valid[bank]) |->
                     addr != $past(op_addr[bank*ADDR_W+:ADDR_W]))
    else $error("%m: bank row %0d issued one cycle apart", addr);

    a_blocked_2 :
    assert property (op_valid[bank] && $past(op_valid[bank], 2) |->
                     addr != $past(op_addr[bank*ADDR_W+:ADDR_W], 2))
    else $error("%m: bank row %0d issued two cycles apart", addr);
  end

endmodule

bind kay_bank_sched kay_bank_sched_checker #(
    .PORTS (PORTS),
    .LANES (LANES),
    .SLOTS (SLOTS),
    .RPB   (RPB),
    .ADDR_W(ADDR_W),
    .OP_W  (OP_W)
) u_bank_sched_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .phase        (phase),
    .pb_rd_en     (pb_rd_en),
    .pb_free_mask (pb_free_mask),
    .op_valid     (op_valid),
    .op_slot      (op_slot),
    .op_row       (op_row),
    .op_addr      (op_addr),
    .retire_valid (retire_valid),
    .lane_op_valid(lane_op_valid),
    .lane_op      (lane_op),
    .bank_op      (bank_op)
);
