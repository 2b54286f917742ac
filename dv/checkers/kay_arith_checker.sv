// ============================================================================
// kay_arith_checker.sv
// Assertions for kay_fp32_add, bound to every instance
// ============================================================================

`include "kay_defs.vh"

module kay_arith_checker (
    input logic        clk,
    input logic [ 1:0] reduce,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] sum,
    input logic        range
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
