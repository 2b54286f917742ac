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
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rec_valid,
    input logic                      rec_in_ready,
    input logic [  `KAY_COUNT_W-1:0] rec_count,
    input logic [               3:0] rec_fill,
    input logic                      dec_valid,
    input logic                      dec_in_ready,
    input logic [               3:0] dec_fill,
    input logic                      rec_keep,
    input logic [               3:0] dec_opcode,
    input logic                      dec_keep,
    input logic                      dec_fault,
    input logic                      dec_push,
    input logic [               3:0] win_valid_reg,
    input logic [   4*PORTS*RPB-1:0] win_pending_reg,
    input logic [         4*RPB-1:0] pick,
    input logic                      pb_rd_en,
    input logic                      op_valid,
    input logic [ `KAY_REDUCE_W-1:0] op_reduce,
    input logic [  `KAY_SCALE_W-1:0] op_in_scale,
    input logic [  `KAY_SCALE_W-1:0] s1_in_scale_reg,
    input logic [    `KAY_FMT_W-1:0] sel_fmt,
    input logic [`KAY_PB_BEAT_W-1:0] pb_rd_beat,
    input logic                      s1_valid_reg,
    input logic [    `KAY_FMT_W-1:0] s1_fmt_reg,
    input logic [               1:0] s1_way_reg,
    input logic [       LANES/4-1:0] upcast_scales,
    input logic                      s2_range_reg,
    input logic                      upcast_range
);

  localparam int PENDING_W = PORTS * RPB;
  localparam int WINDOW = 4;

  wire read_wide = (sel_fmt == `KAY_FMT_FP32);
  wire read_half = (sel_fmt inside {`KAY_FMT_BF16, `KAY_FMT_FP16});
  wire s1_mx = (s1_fmt_reg inside {`KAY_FMT_MX_E4M3, `KAY_FMT_MX_E5M2});
  wire s1_half = (s1_fmt_reg inside {`KAY_FMT_BF16, `KAY_FMT_FP16});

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

  // A fault decision comes without a record, so it never enters the FIFO
  a_fault_not_kept :
  assert property (dec_valid && dec_fault |-> !dec_push)
  else $error("%m: fault decision kept");

  a_decision_pushed :
  assert property (dec_push |-> dec_keep)
  else $error("%m: decision pushed that is not kept");

  c_lane_fault_ignored :
  cover property (dec_valid && dec_fault);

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

  // Code 7 never passes the ingress. An fp32 row starts at way 0 of its group
  // of beats and a 16-bit row at way 0 or 2.
  a_read_format :
  assert property (pb_rd_en |-> sel_fmt != 3'd7)
  else $error("%m: read of a row of format %0d", sel_fmt);

  a_read_wide_aligned :
  assert property (pb_rd_en && read_wide |-> pb_rd_beat[1:0] == 2'd0)
  else $error("%m: fp32 row read from beat %0d", pb_rd_beat);

  a_read_half_aligned :
  assert property (pb_rd_en && read_half |-> !pb_rd_beat[0])
  else $error("%m: 16-bit row read from beat %0d", pb_rd_beat);

  // Scale bytes reach the upcast with MX rows only
  a_scales_mx_only :
  assert property (s1_valid_reg && !s1_mx |-> upcast_scales == '0)
  else $error("%m: scale bytes %h beside a row of format %0d", upcast_scales, s1_fmt_reg);

  // LOAD refuses operator code 3 and the exact flag beside another operator
  a_op_reduce :
  assert property (op_valid |-> op_reduce inside {`KAY_REDUCE_SUM, `KAY_REDUCE_MIN, `KAY_REDUCE_MAX,
                                                   `KAY_REDUCE_EXACT})
  else $error("%m: op with operator %0d", op_reduce);

  // The bank places an exact op on the grid of the scale that its upcast used
  a_op_in_scale :
  assert property (op_valid |-> op_in_scale == $past(s1_in_scale_reg))
  else $error("%m: op with input scale %0d, upcast with %0d", op_in_scale, $past(s1_in_scale_reg));

  // Operators through the lane
  c_lane_sum :
  cover property (op_valid && op_reduce == `KAY_REDUCE_SUM);

  c_lane_min :
  cover property (op_valid && op_reduce == `KAY_REDUCE_MIN);

  c_lane_max :
  cover property (op_valid && op_reduce == `KAY_REDUCE_MAX);

  c_lane_exact :
  cover property (op_valid && op_reduce == `KAY_REDUCE_EXACT);

  // Rows and their side words read in each format
  c_lane_side_e4m3 :
  cover property (s1_valid_reg && s1_fmt_reg == `KAY_FMT_E4M3);

  c_lane_side_e5m2 :
  cover property (s1_valid_reg && s1_fmt_reg == `KAY_FMT_E5M2);

  c_lane_side_fp32 :
  cover property (s1_valid_reg && s1_fmt_reg == `KAY_FMT_FP32);

  c_lane_side_bf16 :
  cover property (s1_valid_reg && s1_fmt_reg == `KAY_FMT_BF16);

  c_lane_side_fp16 :
  cover property (s1_valid_reg && s1_fmt_reg == `KAY_FMT_FP16);

  c_lane_side_mx_e4m3 :
  cover property (s1_valid_reg && s1_fmt_reg == `KAY_FMT_MX_E4M3 && upcast_scales != '0);

  c_lane_side_mx_e5m2 :
  cover property (s1_valid_reg && s1_fmt_reg == `KAY_FMT_MX_E5M2 && upcast_scales != '0);

  // 16-bit rows in both halves of a group of beats
  c_lane_half_row_low :
  cover property (s1_valid_reg && s1_half && s1_way_reg == 2'd0);

  c_lane_half_row_high :
  cover property (s1_valid_reg && s1_half && s1_way_reg == 2'd2);

  // Rows of different formats chosen in consecutive cycles
  c_lane_format_change :
  cover property (pb_rd_en && $past(pb_rd_en) && sel_fmt != $past(sel_fmt));

  // Range flag from the upcast and from the record
  c_lane_range_upcast :
  cover property (op_valid && upcast_range);

  c_lane_range_record :
  cover property (op_valid && s2_range_reg);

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
    .dec_fault      (dec_fault),
    .dec_push       (dec_push),
    .win_valid_reg  (win_valid_reg),
    .win_pending_reg(win_pending_reg),
    .pick           (pick),
    .pb_rd_en       (pb_rd_en),
    .op_valid       (op_valid),
    .op_reduce      (op_reduce),
    .op_in_scale    (op_in_scale),
    .s1_in_scale_reg(s1_in_scale_reg),
    .sel_fmt        (sel_fmt),
    .pb_rd_beat     (pb_rd_beat),
    .s1_valid_reg   (s1_valid_reg),
    .s1_fmt_reg     (s1_fmt_reg),
    .s1_way_reg     (s1_way_reg),
    .upcast_scales  (upcast_scales),
    .s2_range_reg   (s2_range_reg),
    .upcast_range   (upcast_range)
);
