// ============================================================================
// kay_arith_checker.sv
// Assertions for the arithmetic units, bound to every instance
// ============================================================================

`include "kay_defs.vh"

module kay_arith_checker (
    input logic                     clk,
    input logic [`KAY_REDUCE_W-1:0] reduce,
    input logic [             31:0] a,
    input logic [             31:0] b,
    input logic [             31:0] sum,
    input logic                     range
);

  localparam int LATENCY = 3;
  localparam logic [31:0] DEFAULT_NAN = 32'h7FC0_0000;
  localparam logic [31:0] MINUS_ZERO = 32'h8000_0000;
  localparam logic [30:0] MAX_FINITE = 31'h7F7F_FFFF;

  default clocking cb @(posedge clk);
  endclocking

  // The adder has no reset, so checks wait until the pipeline has filled
  int unsigned filled = 0;

  always @(posedge clk) begin
    if (filled < LATENCY) filled <= filled + 1;
  end

  default disable iff (filled < LATENCY);

  function automatic logic is_nan(input logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != 23'd0);
  endfunction

  function automatic logic is_finite_nonzero_or_inf(input logic [31:0] value);
    return (value[30:23] != 8'd0) && !is_nan(value);
  endfunction

  function automatic logic is_finite(input logic [31:0] value);
    return value[30:23] != 8'hFF;
  endfunction

  function automatic logic [31:0] read_operand(input logic [31:0] value);
    return (value[30:23] == 8'd0) ? {value[31], 31'd0} : value;
  endfunction

  wire is_sum = (reduce == `KAY_REDUCE_SUM);
  wire is_order = (reduce == `KAY_REDUCE_MIN) || (reduce == `KAY_REDUCE_MAX);

  // Result encodings
  a_no_subnormal :
  assert property (!$isunknown(sum) && sum[30:23] == 8'd0 |-> sum[22:0] == 23'd0)
  else $error("%m: subnormal result %08h", sum);

  a_default_nan :
  assert property (!$isunknown(sum) && is_nan(sum) |-> sum == DEFAULT_NAN)
  else $error("%m: NaN result %08h is not the default NaN", sum);

  // Adding -0 returns the other operand, which the accumulator's empty
  // slots rely on
  a_minus_zero_b :
  assert property (is_sum && b == MINUS_ZERO && !$isunknown(
      a
  ) && is_finite_nonzero_or_inf(
      a
  ) |-> ##LATENCY sum == $past(
      a, LATENCY
  ))
  else $error("%m: %08h + -0 gave %08h", $past(a, LATENCY), sum);

  a_minus_zero_a :
  assert property (is_sum && a == MINUS_ZERO && !$isunknown(
      b
  ) && is_finite_nonzero_or_inf(
      b
  ) |-> ##LATENCY sum == $past(
      b, LATENCY
  ))
  else $error("%m: -0 + %08h gave %08h", $past(b, LATENCY), sum);

  a_minus_zero_both :
  assert property (is_sum && a == MINUS_ZERO && b == MINUS_ZERO |-> ##LATENCY sum == MINUS_ZERO)
  else $error("%m: -0 + -0 gave %08h", sum);

  // Range clamps and flushes. Finite operands never sum to infinity or NaN,
  // and a minimum or maximum never sets range.
  a_finite_sum :
  assert property (is_sum && !$isunknown(
      {a, b}
  ) && is_finite(
      a
  ) && is_finite(
      b
  ) |-> ##LATENCY is_finite(
      sum
  ))
  else $error("%m: %08h + %08h gave %08h", $past(a, LATENCY), $past(b, LATENCY), sum);

  a_range_sum_only :
  assert property (!is_sum |-> ##LATENCY !range)
  else $error("%m: range set by operator %0d", $past(reduce, LATENCY));

  a_range_value :
  assert property (range |-> sum[30:0] == MAX_FINITE || sum[30:0] == 31'd0)
  else $error("%m: range set with result %08h", sum);

  // A minimum or maximum is one of its operands as read
  wire order_inputs = is_order && !$isunknown({a, b}) && !is_nan(a) && !is_nan(b);
  wire [31:0] read_a = read_operand($past(a, LATENCY));
  wire [31:0] read_b = read_operand($past(b, LATENCY));

  a_order_operand :
  assert property (order_inputs |-> ##LATENCY sum == read_a || sum == read_b)
  else $error("%m: minimum or maximum gave %08h, not an operand", sum);

endmodule

bind kay_fp32_add kay_arith_checker u_arith_checker (.*);

// ============================================================================
// Downcast
// ============================================================================

module kay_downcast_checker #(
    parameter int LANES = 128
) (
    input logic                  clk,
    input logic [  LANES*32-1:0] in_data,
    input logic [`KAY_FMT_W-1:0] s1_fmt_reg,
    input logic                  s1_sat_policy_reg,
    input logic [     LANES-1:0] lane_overflow,
    input logic [  LANES*32-1:0] out_data
);

  localparam int LATENCY = 2;
  localparam logic [14:0] FP16_INF = 15'h7C00;

  default clocking cb @(posedge clk);
  endclocking

  // The downcast has no reset, so checks wait until the pipeline has filled
  int unsigned filled = 0;

  always @(posedge clk) begin
    if (filled < LATENCY) filled <= filled + 1;
  end

  default disable iff (filled < LATENCY);

  // An fp16 infinity under the default policy comes only from an infinite
  // input
  logic [LANES-1:0] input_inf;
  logic [LANES-1:0] stage_inf;
  logic [LANES-1:0] output_inf;
  logic             stage_fp16_clamp;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      input_inf[lane]  = in_data[lane*32+:31] == 31'h7F80_0000;
      output_inf[lane] = out_data[lane*16+:15] == FP16_INF;
    end
  end

  always_ff @(posedge clk) begin
    stage_inf <= input_inf;
    stage_fp16_clamp <= s1_fmt_reg == `KAY_FMT_FP16 && s1_sat_policy_reg == `KAY_SAT_CLAMP;
  end

  a_fp16_clamp_finite :
  assert property (stage_fp16_clamp |-> (output_inf & ~$past(stage_inf)) == '0)
  else $error("%m: fp16 infinity from a finite input under the default policy");

  // Overflow of fp16 under each policy
  wire fp16_overflow = s1_fmt_reg == `KAY_FMT_FP16 && (|lane_overflow);

  c_fp16_overflow_clamp :
  cover property (fp16_overflow && s1_sat_policy_reg == `KAY_SAT_CLAMP);

  c_fp16_overflow_none :
  cover property (fp16_overflow && s1_sat_policy_reg == `KAY_SAT_NONE);

endmodule

bind kay_downcast kay_downcast_checker #(.LANES(LANES)) u_downcast_checker (.*);

// ============================================================================
// Exact grid conversion
// ============================================================================

module kay_exact_grid_checker (
    input logic                    clk,
    input logic [            31:0] in_data,
    input logic [`KAY_EXACT_W-1:0] out_word,
    input logic                    out_range,
    input logic                    s1_normal_reg,
    input logic                    s1_clamp_reg,
    input logic                    s1_right_reg,
    input logic                    guard,
    input logic                    sticky
);

  localparam int LATENCY = 2;

  default clocking cb @(posedge clk);
  endclocking

  // The conversion has no reset, so checks wait until the pipeline has filled
  int unsigned filled = 0;

  always @(posedge clk) begin
    if (filled < LATENCY) filled <= filled + 1;
  end

  default disable iff (filled < LATENCY);

  wire [`KAY_XST_W-1:0] state = out_word[`KAY_EXACT_W-1:`KAY_EXACT_COUNT_W];
  wire [`KAY_EXACT_COUNT_W-1:0] count = out_word[`KAY_EXACT_COUNT_W-1:0];
  wire [`KAY_EXACT_COUNT_W-1:0] count_limit = {1'b1, {(`KAY_EXACT_COUNT_W - 1) {1'b0}}};
  wire rounding = s1_normal_reg && s1_right_reg && !s1_clamp_reg;

  a_grid_special_count :
  assert property (!$isunknown(state) && state != `KAY_XST_FINITE |-> count == '0)
  else $error("%m: state %0d with count %016h", state, count);

  a_grid_count_limit :
  assert property (!$isunknown(count) |-> count != count_limit)
  else $error("%m: count -2^61 is beyond the clamp");

  a_grid_range_finite :
  assert property (out_range |-> state == `KAY_XST_FINITE)
  else $error("%m: range set with state %0d", state);

  // Zero and subnormal operands give a zero count without range
  a_grid_zero :
  assert property (!$isunknown(
      in_data
  ) && in_data[30:23] == 8'd0 |-> ##LATENCY out_word == '0 && !out_range)
  else $error("%m: %08h gave %016h", $past(in_data, LATENCY), out_word);

  c_exact_grid_inexact :
  cover property (rounding && (guard || sticky) && !guard);

  c_exact_grid_tie :
  cover property (rounding && guard && !sticky);

  c_exact_grid_to_zero :
  cover property (out_range && count == '0);

  c_exact_grid_clamp :
  cover property (s1_normal_reg && s1_clamp_reg);

  c_exact_grid_subnormal :
  cover property (in_data[30:23] == 8'd0 && in_data[22:0] != 23'd0);

endmodule

bind kay_exact_grid kay_exact_grid_checker u_exact_grid_checker (.*);

// ============================================================================
// Exact grid adder
// ============================================================================

module kay_exact_add_checker (
    input logic                    clk,
    input logic [`KAY_EXACT_W-1:0] a,
    input logic [`KAY_EXACT_W-1:0] b,
    input logic [`KAY_EXACT_W-1:0] sum,
    input logic                    range,
    input logic                    s1_carry_reg
);

  localparam int LATENCY = `KAY_ADD_LAT;
  localparam logic [`KAY_EXACT_COUNT_W-1:0] COUNT_MAX = {1'b0, {(`KAY_EXACT_COUNT_W - 1) {1'b1}}};

  default clocking cb @(posedge clk);
  endclocking

  // The adder has no reset, so checks wait until the pipeline has filled
  int unsigned filled = 0;

  always @(posedge clk) begin
    if (filled < LATENCY) filled <= filled + 1;
  end

  default disable iff (filled < LATENCY);

  function automatic logic [`KAY_XST_W-1:0] state_of(input logic [`KAY_EXACT_W-1:0] word);
    return word[`KAY_EXACT_W-1:`KAY_EXACT_COUNT_W];
  endfunction

  wire [`KAY_EXACT_COUNT_W-1:0] count = sum[`KAY_EXACT_COUNT_W-1:0];
  wire finite_in = state_of(a) == `KAY_XST_FINITE && state_of(b) == `KAY_XST_FINITE;
  wire opposite = {state_of(a), state_of(b)} == {`KAY_XST_POS_INF, `KAY_XST_NEG_INF} ||
                  {state_of(a), state_of(b)} == {`KAY_XST_NEG_INF, `KAY_XST_POS_INF};

  a_add_special_count :
  assert property (!$isunknown(sum) && state_of(sum) != `KAY_XST_FINITE |-> count == '0)
  else $error("%m: state %0d with count %016h", state_of(sum), count);

  a_add_finite :
  assert property (!$isunknown({a, b}) && finite_in |-> ##LATENCY state_of(sum) == `KAY_XST_FINITE)
  else $error("%m: finite operands gave state %0d", state_of(sum));

  a_add_range_clamp :
  assert property (range |-> count == COUNT_MAX || count == ~COUNT_MAX + 1'b1)
  else $error("%m: range set with count %016h", count);

  // A first arrival adds the zero word and keeps its own value
  wire [`KAY_EXACT_COUNT_W-1:0] a_count = a[`KAY_EXACT_COUNT_W-1:0];
  wire a_legal = (state_of(a) == `KAY_XST_FINITE) ? (a_count != ~COUNT_MAX) : (a_count == '0);

  a_add_zero :
  assert property (!$isunknown(a) && a_legal && b == '0 |-> ##LATENCY sum == $past(a, LATENCY) && !range)
  else $error("%m: %016h + 0 gave %016h", $past(a, LATENCY), sum);

  c_exact_add_clamp_pos :
  cover property (range && !count[`KAY_EXACT_COUNT_W-1]);

  c_exact_add_clamp_neg :
  cover property (range && count[`KAY_EXACT_COUNT_W-1]);

  c_exact_add_opposite_inf :
  cover property (opposite);

  c_exact_add_cancel :
  cover property (finite_in && a_count != '0 && a_count + b[`KAY_EXACT_COUNT_W-1:0] == '0);

  c_exact_add_low_carry :
  cover property (s1_carry_reg);

endmodule

bind kay_exact_add kay_exact_add_checker u_exact_add_checker (.*);

// ============================================================================
// Exact grid word to fp32
// ============================================================================

module kay_exact_round_checker (
    input logic                    clk,
    input logic                    in_exact,
    input logic [`KAY_EXACT_W-1:0] in_word,
    input logic [            31:0] in_data,
    input logic [            31:0] out_data,
    input logic                    s2_exact_reg,
    input logic                    s2_odd_reg,
    input logic                    guard,
    input logic                    sticky,
    input logic                    carry
);

  localparam int LATENCY = `KAY_CONV_LAT;

  default clocking cb @(posedge clk);
  endclocking

  // The conversion has no reset, so checks wait until the pipeline has filled
  int unsigned filled = 0;

  always @(posedge clk) begin
    if (filled < LATENCY) filled <= filled + 1;
  end

  default disable iff (filled < LATENCY);

  wire finite_count = in_word[`KAY_EXACT_W-1:`KAY_EXACT_COUNT_W] == `KAY_XST_FINITE &&
                      in_word[`KAY_EXACT_COUNT_W-1:0] != '0;

  a_round_passed :
  assert property (!$isunknown(in_data) && !in_exact |-> ##LATENCY out_data == $past(in_data, LATENCY))
  else $error("%m: %08h passed as %08h", $past(in_data, LATENCY), out_data);

  // A count other than zero always lands in fp32's normal range
  a_round_normal :
  assert property (!$isunknown(
      in_word
  ) && in_exact && finite_count |-> ##LATENCY out_data[30:23] != 8'd0 && out_data[30:23] != 8'hFF)
  else $error("%m: %016h gave %08h", $past(in_word, LATENCY), out_data);

  c_exact_round_tie_even :
  cover property (s2_exact_reg && !s2_odd_reg && guard && !sticky);

  c_exact_round_carry :
  cover property (s2_exact_reg && !s2_odd_reg && carry);

  c_exact_round_odd_inexact :
  cover property (s2_exact_reg && s2_odd_reg && (guard || sticky));

  c_exact_round_passed_after_exact :
  cover property (in_exact ##1 !in_exact);

endmodule

bind kay_exact_round kay_exact_round_checker u_exact_round_checker (.*);
