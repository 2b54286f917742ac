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
