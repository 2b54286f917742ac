// ============================================================================
// kay_lane_checker.sv
// Assertions for kay_lane record pairing and window
// ============================================================================

`include "kay_defs.vh"

module kay_lane_checker #(
    parameter int PORTS = 8,
    parameter int LANES = 128,
    parameter int RPB   = (`KAY_ROWS_MAX + PORTS - 1) / PORTS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rec_valid,
    input logic                    rec_in_ready,
    input logic [`KAY_COUNT_W-1:0] rec_count,
    input logic [             3:0] rec_fill,
    input logic                    dec_valid,
    input logic                    dec_in_ready,
    input logic [             3:0] dec_fill,
    input logic                    rec_keep,
    input logic [             3:0] dec_opcode,
    input logic                    dec_keep,
    input logic [             3:0] win_valid_reg,
    input logic [ 4*PORTS*RPB-1:0] win_pending_reg,
    input logic [       4*RPB-1:0] pick,
    input logic                    pb_rd_en,
    input logic                    op_valid,
    input logic [`KAY_REDUCE_W-1:0] op_reduce
);

  localparam int PENDING_W = PORTS * RPB;
  localparam int WINDOW = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Eight buffer blocks bound the records in flight, so the FIFOs never fill
  a_record_room :
  assert property (rec_valid |-> rec_in_ready)
  else $error("%m: record FIFO full");

  a_decision_room :
  assert property (dec_valid |-> dec_in_ready)
  else $error("%m: decision FIFO full");

  a_decision_has_record :
  assert property (dec_fill <= rec_fill)
  else $error("%m: %0d decisions wait for %0d records", dec_fill, rec_fill);

  a_record_count :
  assert property (rec_valid |-> rec_count <= `KAY_ROWS_MAX * LANES)
  else $error("%m: record with %0d elements", rec_count);

  // Header-only records and their decisions stay out of the FIFOs
  a_record_kept :
  assert property (rec_keep == (rec_valid && rec_count != 0))
  else $error("%m: record with %0d elements kept %b", rec_count, rec_keep);

  a_decision_kept :
  assert property (dec_keep |-> dec_valid && !(dec_opcode inside {[`KAY_OP_NACK_BUSY:`KAY_OP_ACK]}))
  else $error("%m: decision of opcode %0d kept", dec_opcode);

  // Window entries are packed from the oldest and never empty
  a_window_packed :
  assert property (win_valid_reg inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("%m: window valid bits %b", win_valid_reg);

  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_entry
    a_entry_rows :
    assert property (win_valid_reg[entry] |-> win_pending_reg[entry*PENDING_W+:PENDING_W] != '0)
    else $error("%m: window entry %0d has no rows", entry);
  end

  a_one_pick :
  assert property ($onehot0(pick) && pb_rd_en == (pick != '0))
  else $error("%m: pick %b with read %b", pick, pb_rd_en);

  // LOAD refuses operator code 3
  a_op_reduce :
  assert property (op_valid |-> op_reduce inside {`KAY_REDUCE_SUM, `KAY_REDUCE_MIN, `KAY_REDUCE_MAX})
  else $error("%m: op with operator %0d", op_reduce);

  // Operators through the lane
  c_lane_sum :
  cover property (op_valid && op_reduce == `KAY_REDUCE_SUM);

  c_lane_min :
  cover property (op_valid && op_reduce == `KAY_REDUCE_MIN);

  c_lane_max :
  cover property (op_valid && op_reduce == `KAY_REDUCE_MAX);

endmodule

bind kay_lane kay_lane_checker #(
    .PORTS(PORTS),
    .LANES(LANES),
    .RPB  (RPB)
) u_lane_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rec_valid      (rec_valid),
    .rec_in_ready   (rec_in_ready),
    .rec_count      (rec_count),
    .rec_fill       (rec_fill),
    .dec_valid      (dec_valid),
    .dec_in_ready   (dec_in_ready),
    .dec_fill       (dec_fill),
    .rec_keep       (rec_keep),
    .dec_opcode     (dec_opcode),
    .dec_keep       (dec_keep),
    .win_valid_reg  (win_valid_reg),
    .win_pending_reg(win_pending_reg),
    .pick           (pick),
    .pb_rd_en       (pb_rd_en),
    .op_valid       (op_valid),
    .op_reduce      (op_reduce)
);
