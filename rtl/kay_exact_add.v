// ============================================================================
// kay_exact_add.v
// Exact grid adder with state
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_exact_add (
    input  wire                    clk,
    input  wire [`KAY_EXACT_W-1:0] a,
    input  wire [`KAY_EXACT_W-1:0] b,
    output wire [`KAY_EXACT_W-1:0] sum,
    output wire                    range
);

  localparam COUNT_W = `KAY_EXACT_COUNT_W;
  localparam STATE_W = `KAY_XST_W;
  localparam TOTAL_W = COUNT_W + 1;
  localparam LOW_W = 21;
  localparam HIGH_W = TOTAL_W - LOW_W;
  localparam UPPER_W = COUNT_W - LOW_W;

  localparam [STATE_W-1:0] STATE_FINITE = `KAY_XST_FINITE;
  localparam [STATE_W-1:0] STATE_POS_INF = `KAY_XST_POS_INF;
  localparam [STATE_W-1:0] STATE_NEG_INF = `KAY_XST_NEG_INF;
  localparam [STATE_W-1:0] STATE_NAN = `KAY_XST_NAN;

  localparam [COUNT_W-1:0] COUNT_MAX = {1'b0, {(COUNT_W - 1) {1'b1}}};
  localparam [COUNT_W-1:0] COUNT_MIN = {1'b1, {(COUNT_W - 2) {1'b0}}, 1'b1};

  // ==========================================================================
  // Stage 1: state, low part of the count
  // ==========================================================================
  // The operands come straight from the bank's forwarding select, so this
  // stage holds only the state decode and a short add.

  wire [STATE_W-1:0] a_state = a[`KAY_EXACT_W-1:COUNT_W];
  wire [STATE_W-1:0] b_state = b[`KAY_EXACT_W-1:COUNT_W];

  wire any_nan = (a_state == STATE_NAN) || (b_state == STATE_NAN);
  wire opposite = ((a_state == STATE_POS_INF) && (b_state == STATE_NEG_INF)) ||
                  ((a_state == STATE_NEG_INF) && (b_state == STATE_POS_INF));
  wire [STATE_W-1:0] state = (any_nan || opposite)       ? STATE_NAN
                           : (a_state != STATE_FINITE)   ? a_state
                           :                               b_state;

  wire [LOW_W:0] low_sum = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};

  reg [STATE_W-1:0] s1_state_reg;
  reg [LOW_W-1:0] s1_low_reg;
  reg s1_carry_reg;
  reg [UPPER_W-1:0] s1_a_upper_reg;
  reg [UPPER_W-1:0] s1_b_upper_reg;

  always @(posedge clk) begin
    s1_state_reg   <= state;
    s1_low_reg     <= low_sum[LOW_W-1:0];
    s1_carry_reg   <= low_sum[LOW_W];
    s1_a_upper_reg <= a[COUNT_W-1:LOW_W];
    s1_b_upper_reg <= b[COUNT_W-1:LOW_W];
  end

  // ==========================================================================
  // Stage 2: high part with the low carry
  // ==========================================================================

  wire [HIGH_W-1:0] a_high = {s1_a_upper_reg[UPPER_W-1], s1_a_upper_reg};
  wire [HIGH_W-1:0] b_high = {s1_b_upper_reg[UPPER_W-1], s1_b_upper_reg};
  wire [HIGH_W-1:0] high_sum = a_high + b_high + {{(HIGH_W - 1) {1'b0}}, s1_carry_reg};

  reg [STATE_W-1:0] s2_state_reg;
  reg [TOTAL_W-1:0] s2_total_reg;
  reg s2_low_zero_reg;

  always @(posedge clk) begin
    s2_state_reg    <= s1_state_reg;
    s2_total_reg    <= {high_sum, s1_low_reg};
    s2_low_zero_reg <= (s1_low_reg == {LOW_W{1'b0}});
  end

  // ==========================================================================
  // Stage 3: clamp to +-(2^61 - 1), pack
  // ==========================================================================

  // -2^61 fits the count field but lies beyond the clamp
  wire total_sign = s2_total_reg[TOTAL_W-1];
  wire count_sign = s2_total_reg[COUNT_W-1];
  wire rest_zero = s2_low_zero_reg && (s2_total_reg[COUNT_W-2:LOW_W] == {(UPPER_W - 1) {1'b0}});
  wire over_pos = !total_sign && count_sign;
  wire over_neg = total_sign && (!count_sign || rest_zero);
  wire finite = (s2_state_reg == STATE_FINITE);

  wire [COUNT_W-1:0] count = !finite  ? {COUNT_W{1'b0}}
                           : over_pos ? COUNT_MAX
                           : over_neg ? COUNT_MIN
                           :            s2_total_reg[COUNT_W-1:0];

  reg [`KAY_EXACT_W-1:0] sum_reg;
  reg range_reg;

  always @(posedge clk) begin
    sum_reg   <= {s2_state_reg, count};
    range_reg <= finite && (over_pos || over_neg);
  end

  assign sum   = sum_reg;
  assign range = range_reg;

endmodule

`default_nettype wire
