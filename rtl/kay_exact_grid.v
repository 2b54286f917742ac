// ============================================================================
// kay_exact_grid.v
// fp32 operand to exact grid word
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_exact_grid (
    input  wire                    clk,
    input  wire [            31:0] in_data,
    input  wire [`KAY_SCALE_W-1:0] in_scale,
    output wire [`KAY_EXACT_W-1:0] out_word,
    output wire                    out_range
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = FRAC_W + 2;
  localparam COUNT_W = `KAY_EXACT_COUNT_W;
  localparam DIST_W = 10;
  localparam LEFT_W = 6;
  localparam RIGHT_W = 5;
  localparam TAIL_W = 31;
  localparam ALIGN_W = MANT_W + TAIL_W;

  localparam [EXP_W-1:0] EXP_ALL_ONES = {EXP_W{1'b1}};
  localparam [`KAY_XST_W-1:0] STATE_FINITE = `KAY_XST_FINITE;
  localparam [`KAY_XST_W-1:0] STATE_POS_INF = `KAY_XST_POS_INF;
  localparam [`KAY_XST_W-1:0] STATE_NEG_INF = `KAY_XST_NEG_INF;
  localparam [`KAY_XST_W-1:0] STATE_NAN = `KAY_XST_NAN;

  // x / u = mantissa x 2^(exponent - 127 - 23 - (in_scale - 16))
  localparam signed [DIST_W-1:0] DIST_BASE = 127 + FRAC_W - `KAY_EXACT_GRID_BIAS;

  // A mantissa of 24 bits shifted left by more than this reaches 2^61
  localparam signed [DIST_W-1:0] LEFT_MAX = COUNT_W - MANT_W;
  localparam [RIGHT_W-1:0] RIGHT_MAX = TAIL_W;

  localparam [COUNT_W-1:0] COUNT_MAX = {1'b0, {(COUNT_W - 1) {1'b1}}};
  localparam [COUNT_W-1:0] COUNT_MIN = {1'b1, {(COUNT_W - 2) {1'b0}}, 1'b1};

  // ==========================================================================
  // Stage 1: classify, shift distances, signed mantissa
  // ==========================================================================

  wire in_sign = in_data[31];
  wire [EXP_W-1:0] in_exp = in_data[30:23];
  wire [FRAC_W-1:0] in_frac = in_data[22:0];

  wire exp_max = (in_exp == EXP_ALL_ONES);
  wire exp_zero = (in_exp == {EXP_W{1'b0}});
  wire frac_zero = (in_frac == {FRAC_W{1'b0}});
  wire normal = !exp_max && !exp_zero;

  wire [`KAY_XST_W-1:0] state = !exp_max  ? STATE_FINITE
                              : !frac_zero ? STATE_NAN
                              : in_sign    ? STATE_NEG_INF
                              :              STATE_POS_INF;

  // Both directions are formed at once, so that neither waits on a negation
  wire signed [DIST_W-1:0] exp_ext = $signed({{(DIST_W - EXP_W) {1'b0}}, in_exp});
  wire signed [DIST_W-1:0] scale_ext = $signed(
      {{(DIST_W - `KAY_SCALE_W) {in_scale[`KAY_SCALE_W-1]}}, in_scale}
  );
  wire signed [DIST_W-1:0] left_dist = exp_ext - scale_ext - DIST_BASE;
  wire signed [DIST_W-1:0] right_dist = DIST_BASE + scale_ext - exp_ext;

  wire go_right = left_dist[DIST_W-1];
  wire clamp = (left_dist > LEFT_MAX);
  wire right_far = (right_dist[DIST_W-1:RIGHT_W] != {(DIST_W - RIGHT_W) {1'b0}});
  wire [RIGHT_W-1:0] right_amount = right_far ? RIGHT_MAX : right_dist[RIGHT_W-1:0];

  wire [MANT_W-1:0] magnitude = {2'b01, in_frac};
  wire [MANT_W-1:0] mantissa = in_sign ? (~magnitude + {{(MANT_W - 1) {1'b0}}, 1'b1}) : magnitude;

  reg [`KAY_XST_W-1:0] s1_state_reg;
  reg s1_normal_reg;
  reg s1_sign_reg;
  reg s1_clamp_reg;
  reg s1_right_reg;
  reg [LEFT_W-1:0] s1_left_amount_reg;
  reg [RIGHT_W-1:0] s1_right_amount_reg;
  reg [MANT_W-1:0] s1_mantissa_reg;

  always @(posedge clk) begin
    s1_state_reg        <= state;
    s1_normal_reg       <= normal;
    s1_sign_reg         <= in_sign;
    s1_clamp_reg        <= clamp;
    s1_right_reg        <= go_right;
    s1_left_amount_reg  <= left_dist[LEFT_W-1:0];
    s1_right_amount_reg <= right_amount;
    s1_mantissa_reg     <= mantissa;
  end

  // ==========================================================================
  // Stage 2: shift, round to nearest even, clamp
  // ==========================================================================

  wire [COUNT_W-1:0] mantissa_ext = {
    {(COUNT_W - MANT_W) {s1_mantissa_reg[MANT_W-1]}}, s1_mantissa_reg
  };
  wire [COUNT_W-1:0] left_count = mantissa_ext << s1_left_amount_reg;

  // Distances past 31 leave a quotient of 0 or -1 with the guard bit of the
  // sign, which rounds to zero as the whole distance would.
  wire [ALIGN_W-1:0] aligned = $signed({s1_mantissa_reg, {TAIL_W{1'b0}}}) >>> s1_right_amount_reg;
  wire [MANT_W-1:0] quotient = aligned[ALIGN_W-1:TAIL_W];
  wire guard = aligned[TAIL_W-1];
  wire sticky = (aligned[TAIL_W-2:0] != {(TAIL_W - 1) {1'b0}});
  wire round_up = guard && (sticky || quotient[0]);
  wire [MANT_W-1:0] rounded = quotient + {{(MANT_W - 1) {1'b0}}, round_up};
  wire [COUNT_W-1:0] right_count = {{(COUNT_W - MANT_W) {rounded[MANT_W-1]}}, rounded};

  wire [COUNT_W-1:0] clamp_count = s1_sign_reg ? COUNT_MIN : COUNT_MAX;
  wire [COUNT_W-1:0] count = !s1_normal_reg ? {COUNT_W{1'b0}}
                           : s1_clamp_reg   ? clamp_count
                           : s1_right_reg   ? right_count
                           :                  left_count;

  wire range_next = s1_normal_reg && (s1_clamp_reg || (s1_right_reg && (guard || sticky)));

  reg [`KAY_EXACT_W-1:0] out_word_reg;
  reg out_range_reg;

  always @(posedge clk) begin
    out_word_reg  <= {s1_state_reg, count};
    out_range_reg <= range_next;
  end

  assign out_word  = out_word_reg;
  assign out_range = out_range_reg;

endmodule

`default_nettype wire
