// ============================================================================
// kay_acc_bank_cover.sv
// Cover points of forwarding, operators, special values, ECC and range
// ============================================================================

`include "kay_defs.vh"

module kay_acc_bank_cover #(
    parameter int LANES = 128
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  op_valid,
    input logic                  op_kind,
    input logic                  op_add,
    input logic                  first_arrival,
    input logic [`KAY_REDUCE_W-1:0] op_reduce,
    input logic [`KAY_REDUCE_W-1:0] s3_lane_reduce_reg,
    input logic                  ahead3,
    input logic                  ahead4,
    input logic                  ahead5,
    input logic                  ahead6,
    input logic                  s3_check_reg,
    input logic [  LANES*32-1:0] s3_data_reg,
    input logic [  LANES*32-1:0] operand,
    input logic                  ecc_corr,
    input logic                  poison_valid,
    input logic [  LANES*32-1:0] write_sum,
    input logic [     LANES-1:0] lane_range,
    input logic                  write_valid,
    input logic                  s6_to_result_reg,
    input logic [`KAY_FMT_W-1:0] s6_out_fmt_reg,
    input logic                  own_range,
    input logic                  held_range,
    input logic                  row_valid,
    input logic                  row_range,
    input logic                  row_saturated
);

  localparam int DEPTH = 6;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  // The youngest write ahead is the one forwarded. Spacings 4 and 5 cannot
  // meet spacing 3, but spacing 6 can.

  c_forward_spacing_3 :
  cover property (ahead3);

  c_forward_spacing_4 :
  cover property (ahead4);

  c_forward_spacing_5 :
  cover property (ahead5);

  c_forward_spacing_6 :
  cover property (ahead6 && !ahead3);

  // First write of a row, k cycles ahead of an add to the same row
  logic [DEPTH:1] first_history;

  always_ff @(posedge clk) begin
    if (!rst_n) first_history <= '0;
    else first_history <= {first_history[DEPTH-1:1], op_add && first_arrival};
  end

  c_first_write_spacing_3 :
  cover property (ahead3 && first_history[3]);

  c_first_write_spacing_4 :
  cover property (ahead4 && first_history[4]);

  c_first_write_spacing_5 :
  cover property (ahead5 && first_history[5]);

  c_first_write_spacing_6 :
  cover property (ahead6 && !ahead3 && first_history[6]);

  // ==========================================================================
  // Operators
  // ==========================================================================

  wire is_sum = (op_reduce == `KAY_REDUCE_SUM);
  wire is_min = (op_reduce == `KAY_REDUCE_MIN);
  wire is_max = (op_reduce == `KAY_REDUCE_MAX);

  c_forward_spacing_3_sum :
  cover property (ahead3 && is_sum);

  c_forward_spacing_4_sum :
  cover property (ahead4 && is_sum);

  c_forward_spacing_5_sum :
  cover property (ahead5 && is_sum);

  c_forward_spacing_6_sum :
  cover property (ahead6 && !ahead3 && is_sum);

  c_forward_spacing_3_min :
  cover property (ahead3 && is_min);

  c_forward_spacing_4_min :
  cover property (ahead4 && is_min);

  c_forward_spacing_5_min :
  cover property (ahead5 && is_min);

  c_forward_spacing_6_min :
  cover property (ahead6 && !ahead3 && is_min);

  c_forward_spacing_3_max :
  cover property (ahead3 && is_max);

  c_forward_spacing_4_max :
  cover property (ahead4 && is_max);

  c_forward_spacing_5_max :
  cover property (ahead5 && is_max);

  c_forward_spacing_6_max :
  cover property (ahead6 && !ahead3 && is_max);

  c_first_arrival_sum :
  cover property (op_add && first_arrival && is_sum);

  c_first_arrival_min :
  cover property (op_add && first_arrival && is_min);

  c_first_arrival_max :
  cover property (op_add && first_arrival && is_max);

  // ==========================================================================
  // Special sums at the adder input
  // ==========================================================================

  function automatic logic is_nan(input logic [31:0] value);
    return value[30:23] == 8'hFF && value[22:0] != 0;
  endfunction

  function automatic logic is_inf(input logic [31:0] value);
    return value[30:0] == 31'h7F80_0000;
  endfunction

  logic        nan_operand;
  logic        zero_pair_plus_minus;
  logic        zero_pair_minus_plus;
  logic        opposite_zeros;
  logic        cancelling;
  logic        row_special;
  logic [31:0] a;
  logic [31:0] b;
  logic        opposite;

  always_comb begin
    nan_operand = 1'b0;
    zero_pair_plus_minus = 1'b0;
    zero_pair_minus_plus = 1'b0;
    opposite_zeros = 1'b0;
    cancelling = 1'b0;
    row_special = 1'b1;
    a = '0;
    b = '0;
    opposite = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      a = s3_data_reg[lane*32+:32];
      b = operand[lane*32+:32];
      opposite = a[31] != b[31];
      nan_operand |= is_nan(a) || is_nan(b);
      zero_pair_plus_minus |= a == 32'h0000_0000 && b == 32'h8000_0000;
      zero_pair_minus_plus |= a == 32'h8000_0000 && b == 32'h0000_0000;
      opposite_zeros |= opposite && a[30:0] == 0 && b[30:0] == 0;
      cancelling |= opposite && a[30:0] == b[30:0] && a[30:0] != 0 && a[30:23] != 8'hFF;
      row_special &= is_nan(a) || is_nan(b) || (is_inf(a) && is_inf(b) && opposite);
    end
  end

  c_add_opposite_zeros :
  cover property (s3_check_reg && opposite_zeros);

  c_add_cancel :
  cover property (s3_check_reg && cancelling);

  c_add_row_nan_or_opposite_inf :
  cover property (s3_check_reg && row_special);

  // First arrivals enter the lanes as sums, so the lane operator alone
  // marks a minimum or maximum step.
  wire lane_min = (s3_lane_reduce_reg == `KAY_REDUCE_MIN);
  wire lane_max = (s3_lane_reduce_reg == `KAY_REDUCE_MAX);

  c_min_nan_operand :
  cover property (s3_check_reg && lane_min && nan_operand);

  c_max_nan_operand :
  cover property (s3_check_reg && lane_max && nan_operand);

  c_min_zeros_plus_minus :
  cover property (s3_check_reg && lane_min && zero_pair_plus_minus);

  c_min_zeros_minus_plus :
  cover property (s3_check_reg && lane_min && zero_pair_minus_plus);

  c_max_zeros_plus_minus :
  cover property (s3_check_reg && lane_max && zero_pair_plus_minus);

  c_max_zeros_minus_plus :
  cover property (s3_check_reg && lane_max && zero_pair_minus_plus);

  // ==========================================================================
  // ECC on the accumulator word
  // ==========================================================================

  c_acc_ecc_single :
  cover property (ecc_corr);

  c_acc_ecc_double :
  cover property (poison_valid);

  // ==========================================================================
  // Range
  // ==========================================================================

  localparam int ROW_EVENT = 7;

  logic clamp_lane;
  logic flush_lane;

  always_comb begin
    clamp_lane = 1'b0;
    flush_lane = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      clamp_lane |= lane_range[lane] && write_sum[lane*32+:31] == 31'h7F7F_FFFF;
      flush_lane |= lane_range[lane] && write_sum[lane*32+:31] == 31'd0;
    end
  end

  c_acc_clamp :
  cover property (write_valid && clamp_lane);

  c_acc_flush_range :
  cover property (write_valid && flush_lane);

  // Result writes, followed to their row event
  logic [ROW_EVENT:1] result_history;
  logic [`KAY_FMT_W-1:0] event_fmt;

  always_ff @(posedge clk) begin
    if (!rst_n) result_history <= '0;
    else result_history <= {result_history[ROW_EVENT-1:1], op_valid && op_kind == `KAY_OPK_RESULT};
    event_fmt <= s6_out_fmt_reg;
  end

  c_range_final_op :
  cover property (row_valid && row_range && !result_history[ROW_EVENT]);

  c_range_result_write :
  cover property (row_valid && row_range && result_history[ROW_EVENT]);

  // A final op that sets no range bit itself reports an older op's
  c_range_final_from_row :
  cover property (s6_to_result_reg && !result_history[ROW_EVENT-1] && held_range && !own_range);

  c_saturated_fp16 :
  cover property (row_valid && row_saturated && event_fmt == `KAY_FMT_FP16);

endmodule

bind kay_acc_bank kay_acc_bank_cover #(.LANES(LANES)) u_acc_bank_cover (.*);
