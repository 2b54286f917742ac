// ============================================================================
// kay_acc_bank_cover.sv
// Cover points of forwarding, operators, exact sums, ECC and range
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
    input logic                  op_exact,
    input logic [`KAY_REDUCE_W-1:0] op_reduce,
    input logic [`KAY_REDUCE_W-1:0] s3_lane_reduce_reg,
    input logic                  ahead3,
    input logic                  ahead4,
    input logic                  ahead5,
    input logic                  ahead6,
    input logic                  s3_check_reg,
    input logic                  sram_used,
    input logic                  s2_exact_reg,
    input logic [     LANES-1:0] single_low,
    input logic [     LANES-1:0] single_high,
    input logic [     LANES-1:0] double_low,
    input logic [     LANES-1:0] double_high,
    input logic [  LANES*32-1:0] s3_data_reg,
    input logic [  LANES*32-1:0] operand,
    input logic                  ecc_corr,
    input logic                  poison_valid,
    input logic [  LANES*32-1:0] write_sum,
    input logic [     LANES-1:0] lane_range,
    input logic                  s3_exact_reg,
    input logic [  LANES*64-1:0] grid_word,
    input logic [     LANES-1:0] grid_range,
    input logic                  s6_exact_reg,
    input logic [  LANES*64-1:0] exact_sum,
    input logic [     LANES-1:0] exact_range,
    input logic                  round_odd,
    input logic                  write_valid,
    input logic                  s6_to_result_reg,
    input logic [`KAY_FMT_W-1:0] slice_out_fmt,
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
  // Exact sums
  // ==========================================================================

  c_exact_first_arrival :
  cover property (op_exact && first_arrival);

  c_exact_forward_spacing_3 :
  cover property (ahead3 && op_exact);

  c_exact_forward_spacing_4 :
  cover property (ahead4 && op_exact);

  c_exact_forward_spacing_5 :
  cover property (ahead5 && op_exact);

  c_exact_forward_spacing_6 :
  cover property (ahead6 && !ahead3 && op_exact);

  // States of the words of final exact ops, and their rounding
  localparam logic [`KAY_EXACT_COUNT_W-1:0] POSITIVE_CLAMP = 62'h1FFF_FFFF_FFFF_FFFF;
  localparam logic [`KAY_EXACT_COUNT_W-1:0] NEGATIVE_CLAMP = 62'h2000_0000_0000_0001;

  logic [`KAY_XST_W-1:0] state;
  logic [          3:0] final_states;
  logic                 grid_rounded;
  logic                 grid_clamped;
  logic                 clamp_count;

  always_comb begin
    final_states = '0;
    grid_rounded = 1'b0;
    grid_clamped = 1'b0;
    state = '0;
    clamp_count = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      state = exact_sum[lane*64+62+:`KAY_XST_W];
      final_states[state] = 1'b1;
      clamp_count = grid_word[lane*64+:`KAY_EXACT_COUNT_W] == POSITIVE_CLAMP ||
          grid_word[lane*64+:`KAY_EXACT_COUNT_W] == NEGATIVE_CLAMP;
      grid_rounded |= grid_range[lane] && !clamp_count;
      grid_clamped |= grid_range[lane] && clamp_count;
    end
  end

  wire exact_final = s6_to_result_reg && s6_exact_reg;

  c_exact_row_finite :
  cover property (exact_final && final_states[`KAY_XST_FINITE]);

  c_exact_row_pos_inf :
  cover property (exact_final && final_states[`KAY_XST_POS_INF]);

  c_exact_row_neg_inf :
  cover property (exact_final && final_states[`KAY_XST_NEG_INF]);

  c_exact_row_nan :
  cover property (exact_final && final_states[`KAY_XST_NAN]);

  c_exact_round_even :
  cover property (exact_final && !round_odd);

  c_exact_round_odd :
  cover property (exact_final && round_odd);

  // Range causes of exact ops
  c_range_grid_round :
  cover property (s3_exact_reg && grid_rounded);

  c_range_grid_clamp :
  cover property (s3_exact_reg && grid_clamped);

  c_range_sum_clamp :
  cover property (write_valid && s6_exact_reg && (|exact_range));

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

  // Errors in each half of an exact word that becomes the operand
  logic [3:0] exact_errors;

  always_ff @(posedge clk) begin
    exact_errors <= {4{s2_exact_reg}} & {|double_high, |double_low, |single_high, |single_low};
  end

  c_exact_ecc_single_even :
  cover property (sram_used && exact_errors[0]);

  c_exact_ecc_single_odd :
  cover property (sram_used && exact_errors[1]);

  c_exact_ecc_double_even :
  cover property (sram_used && exact_errors[2]);

  c_exact_ecc_double_odd :
  cover property (sram_used && exact_errors[3]);

  // ==========================================================================
  // Range
  // ==========================================================================

  localparam int WRITE_STAGE = 6;
  localparam int ROW_EVENT = WRITE_STAGE + `KAY_CONV_LAT + 1;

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
    event_fmt <= slice_out_fmt;
  end

  c_range_final_op :
  cover property (row_valid && row_range && !result_history[ROW_EVENT]);

  c_range_result_write :
  cover property (row_valid && row_range && result_history[ROW_EVENT]);

  // A final op that sets no range bit itself reports an older op's
  c_range_final_from_row :
  cover property (s6_to_result_reg && !result_history[WRITE_STAGE] && held_range && !own_range);

  c_saturated_fp16 :
  cover property (row_valid && row_saturated && event_fmt == `KAY_FMT_FP16);

  // Row events of a final op and a result write in consecutive cycles,
  // which pass the conversion stages one cycle apart
  logic last_row_valid;
  logic last_row_result;

  always_ff @(posedge clk) begin
    if (!rst_n) last_row_valid <= 1'b0;
    else last_row_valid <= row_valid;
    last_row_result <= result_history[ROW_EVENT];
  end

  c_row_final_then_result :
  cover property (row_valid && result_history[ROW_EVENT] && last_row_valid && !last_row_result);

  c_row_result_then_final :
  cover property (row_valid && !result_history[ROW_EVENT] && last_row_valid && last_row_result);

endmodule

bind kay_acc_bank kay_acc_bank_cover #(.LANES(LANES)) u_acc_bank_cover (.*);
