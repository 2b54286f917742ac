// ============================================================================
// kay_fp32_add.v
// Pipelined fp32 adder with minimum and maximum
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_fp32_add (
    input  wire                     clk,
    input  wire [`KAY_REDUCE_W-1:0] reduce,
    input  wire [             31:0] a,
    input  wire [             31:0] b,
    output wire [             31:0] sum,
    output wire                     range
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MAG_W = EXP_W + FRAC_W;
  localparam MANT_W = FRAC_W + 1;
  localparam EXT_W = MANT_W + 3;
  localparam SUM_W = EXT_W + 1;
  localparam ALIGN_W = MANT_W + 32;
  localparam LZC_W = 5;
  localparam NORM_EXP_W = EXP_W + 2;

  localparam [EXP_W-1:0] EXP_ALL_ONES = {EXP_W{1'b1}};
  localparam [31:0] DEFAULT_NAN = 32'h7FC0_0000;
  localparam [MAG_W-1:0] MAX_FINITE = 31'h7F7F_FFFF;
  localparam [LZC_W-1:0] LZC_ZERO_SUM = 5'd28;
  localparam signed [NORM_EXP_W-1:0] EXP_INF = 10'sd255;

  // ==========================================================================
  // Stage 1: classify, order by magnitude, align
  // ==========================================================================

  wire a_sign = a[31];
  wire [EXP_W-1:0] a_exp = a[30:23];
  wire [FRAC_W-1:0] a_frac = a[22:0];
  wire b_sign = b[31];
  wire [EXP_W-1:0] b_exp = b[30:23];
  wire [FRAC_W-1:0] b_frac = b[22:0];

  wire a_inf = (a_exp == EXP_ALL_ONES) && (a_frac == {FRAC_W{1'b0}});
  wire a_nan = (a_exp == EXP_ALL_ONES) && (a_frac != {FRAC_W{1'b0}});
  wire b_inf = (b_exp == EXP_ALL_ONES) && (b_frac == {FRAC_W{1'b0}});
  wire b_nan = (b_exp == EXP_ALL_ONES) && (b_frac != {FRAC_W{1'b0}});

  // Subnormal operands are read as zero
  wire a_normal = (a_exp != {EXP_W{1'b0}});
  wire b_normal = (b_exp != {EXP_W{1'b0}});
  wire [MAG_W-1:0] a_mag = a_normal ? a[30:0] : {MAG_W{1'b0}};
  wire [MAG_W-1:0] b_mag = b_normal ? b[30:0] : {MAG_W{1'b0}};

  // Special results
  wire special_nan = a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
  wire special = a_nan || b_nan || a_inf || b_inf;
  wire [31:0] special_value = special_nan ? DEFAULT_NAN
                            : a_inf       ? {a_sign, EXP_ALL_ONES, {FRAC_W{1'b0}}}
                            :               {b_sign, EXP_ALL_ONES, {FRAC_W{1'b0}}};

  // Order by magnitude
  wire swap = (a_mag < b_mag);
  wire [EXP_W-1:0] a_minus_b = a_exp - b_exp;
  wire [EXP_W-1:0] b_minus_a = b_exp - a_exp;
  wire [EXP_W-1:0] exp_diff = swap ? b_minus_a : a_minus_b;
  wire [MAG_W-1:0] big_mag = swap ? b_mag : a_mag;
  wire [MAG_W-1:0] small_mag = swap ? a_mag : b_mag;
  wire big_sign = swap ? b_sign : a_sign;
  wire [EXP_W-1:0] big_exp = big_mag[MAG_W-1:FRAC_W];
  wire [MANT_W-1:0] big_mant = {big_exp != {EXP_W{1'b0}}, big_mag[FRAC_W-1:0]};
  wire [MANT_W-1:0] small_mant = {
    small_mag[MAG_W-1:FRAC_W] != {EXP_W{1'b0}}, small_mag[FRAC_W-1:0]
  };

  // Align the smaller operand. Distances past 26 leave only the sticky bit.
  wire [4:0] align_shift = (exp_diff[EXP_W-1:5] != 3'd0) ? 5'd31 : exp_diff[4:0];
  wire [ALIGN_W-1:0] align_full = {small_mant, 32'd0} >> align_shift;
  wire [EXT_W-1:0] small_ext = {align_full[ALIGN_W-1:30], |align_full[29:0]};

  // Minimum and maximum. Operands of equal magnitude and sign are equal as
  // read, so either may be taken.
  wire select_min = (reduce == `KAY_REDUCE_MIN);
  wire select_max = (reduce == `KAY_REDUCE_MAX);
  wire min_is_a = (a_sign != b_sign) ? a_sign : (swap ^ a_sign);
  wire take_a = select_min ? min_is_a : !min_is_a;
  wire [31:0] order_value = (a_nan || b_nan) ? DEFAULT_NAN
                          : take_a           ? {a_sign, a_mag}
                          :                    {b_sign, b_mag};

  // A minimum or maximum leaves by the special-value path
  wire compare = select_min || select_max;
  wire pass_special = special || compare;
  wire [31:0] pass_value = compare ? order_value : special_value;

  reg s1_special_reg;
  reg [31:0] s1_special_value_reg;
  reg s1_sign_reg;
  reg s1_zero_sign_reg;
  reg s1_subtract_reg;
  reg [EXP_W-1:0] s1_exp_reg;
  reg [MANT_W-1:0] s1_big_reg;
  reg [EXT_W-1:0] s1_small_reg;

  always @(posedge clk) begin
    s1_special_reg       <= pass_special;
    s1_special_value_reg <= pass_value;
    s1_sign_reg          <= big_sign;
    s1_zero_sign_reg     <= a_sign && b_sign;
    s1_subtract_reg      <= a_sign != b_sign;
    s1_exp_reg           <= big_exp;
    s1_big_reg           <= big_mant;
    s1_small_reg         <= small_ext;
  end

  // ==========================================================================
  // Stage 2: add or subtract, first two levels of the zero count
  // ==========================================================================

  wire [SUM_W-1:0] big_term = {1'b0, s1_big_reg, 3'b000};
  wire [SUM_W-1:0] small_term = {1'b0, s1_small_reg};
  wire [SUM_W-1:0] mant_sum = s1_subtract_reg ? (big_term - small_term) : (big_term + small_term);

  // Leading zeros. The padded ones cap the count at 28 for a zero sum.
  wire [     31:1] lzc_in = {mant_sum, 3'b111};
  wire             lzc_16 = (lzc_in[31:16] == 16'd0);
  wire [     15:1] lzc_in16 = lzc_16 ? lzc_in[15:1] : lzc_in[31:17];
  wire             lzc_8 = (lzc_in16[15:8] == 8'd0);
  wire [      7:1] lzc_in8 = lzc_8 ? lzc_in16[7:1] : lzc_in16[15:9];

  reg              s2_special_reg;
  reg  [     31:0] s2_special_value_reg;
  reg              s2_sign_reg;
  reg              s2_zero_sign_reg;
  reg  [EXP_W-1:0] s2_exp_reg;
  reg  [SUM_W-1:0] s2_sum_reg;
  reg  [      1:0] s2_lzc_high_reg;
  reg  [      7:1] s2_lzc_rest_reg;

  always @(posedge clk) begin
    s2_special_reg       <= s1_special_reg;
    s2_special_value_reg <= s1_special_value_reg;
    s2_sign_reg          <= s1_sign_reg;
    s2_zero_sign_reg     <= s1_zero_sign_reg;
    s2_exp_reg           <= s1_exp_reg;
    s2_sum_reg           <= mant_sum;
    s2_lzc_high_reg      <= {lzc_16, lzc_8};
    s2_lzc_rest_reg      <= lzc_in8;
  end

  // ==========================================================================
  // Stage 3: finish the count, normalize, round, pack
  // ==========================================================================

  // The low count bits are found here, while the sum is shifted by the two
  // high ones, so that they are ready for the last three shift levels.
  wire lzc_4 = (s2_lzc_rest_reg[7:4] == 4'd0);
  wire [3:1] lzc_in4 = lzc_4 ? s2_lzc_rest_reg[3:1] : s2_lzc_rest_reg[7:5];
  wire lzc_2 = (lzc_in4[3:2] == 2'd0);
  wire lzc_1 = lzc_2 ? ~lzc_in4[1] : ~lzc_in4[3];
  wire [LZC_W-1:0] lzc = {s2_lzc_high_reg, lzc_4, lzc_2, lzc_1};

  wire [SUM_W-1:0] norm_high = s2_sum_reg << {s2_lzc_high_reg, 3'b000};
  wire [SUM_W-1:0] norm = norm_high << lzc[2:0];
  wire [MANT_W-1:0] norm_mant = norm[SUM_W-1:4];
  wire guard = norm[3];
  wire sticky = |norm[2:0];
  wire round_up = guard && (sticky || norm_mant[0]);
  wire [MANT_W:0] round_mant = {1'b0, norm_mant} + {{MANT_W{1'b0}}, round_up};

  // Exponent of the rounded result, signed so that underflow shows as <= 0
  wire signed [NORM_EXP_W-1:0] norm_exp = $signed(
      {2'b00, s2_exp_reg}
  ) + 10'sd1 - $signed(
      {5'd0, lzc}
  );
  wire signed [NORM_EXP_W-1:0] round_exp = norm_exp + $signed({9'd0, round_mant[MANT_W]});

  wire zero_sum = (lzc == LZC_ZERO_SUM);
  wire underflow = (round_exp <= 10'sd0);
  wire overflow = (round_exp >= EXP_INF);

  // A finite sum past the largest finite value is clamped to it, and a
  // non-zero sum below 2^-126 is flushed. Either is reported on range, from
  // a register of its own beside the sum.
  reg [31:0] sum_reg;
  wire [31:0] sum_next;
  reg range_reg;
  wire range_next;

  assign sum_next = s2_special_reg ? s2_special_value_reg
                  : zero_sum       ? {s2_zero_sign_reg, 31'd0}
                  : underflow      ? {s2_sign_reg, 31'd0}
                  : overflow       ? {s2_sign_reg, MAX_FINITE}
                  :                  {s2_sign_reg, round_exp[EXP_W-1:0], round_mant[FRAC_W-1:0]};
  assign range_next = !s2_special_reg && !zero_sum && (underflow || overflow);

  always @(posedge clk) begin
    sum_reg <= sum_next;
  end

  always @(posedge clk) begin
    range_reg <= range_next;
  end

  assign sum   = sum_reg;
  assign range = range_reg;

endmodule

`default_nettype wire
