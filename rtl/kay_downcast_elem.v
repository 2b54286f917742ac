// ============================================================================
// kay_downcast_elem.v
// One lane of the scaled fp32 narrowing
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_downcast_elem (
    input  wire                         clk,
    input  wire        [          31:0] in_value,
    input  wire        [`KAY_FMT_W-1:0] out_fmt,
    input  wire signed [           6:0] out_scale,
    input  wire        [`KAY_FMT_W-1:0] stage_fmt,
    input  wire                         stage_sat_policy,
    output wire        [          31:0] out_value,
    output wire                         out_overflow
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = FRAC_W + 1;
  localparam MAG_W = 31;
  localparam TEXP_W = 10;
  localparam SHIFT_W = 5;
  localparam ALIGN_W = MANT_W + 26;

  // Target exponent offsets from the fp32 bias, and fraction widths
  localparam signed [TEXP_W-1:0] E4M3_ADJUST = -10'sd120;
  localparam signed [TEXP_W-1:0] E5M2_ADJUST = -10'sd112;
  localparam signed [TEXP_W-1:0] FP16_ADJUST = -10'sd112;
  localparam signed [TEXP_W-1:0] WIDE_ADJUST = 10'sd0;
  localparam [TEXP_W-1:0] E4M3_FRAC_SHIFT = 10'd20;
  localparam [TEXP_W-1:0] E5M2_FRAC_SHIFT = 10'd21;
  localparam [TEXP_W-1:0] FP16_FRAC_SHIFT = 10'd13;
  localparam [TEXP_W-1:0] BF16_FRAC_SHIFT = 10'd16;
  localparam [TEXP_W-1:0] FP32_FRAC_SHIFT = 10'd0;
  localparam [TEXP_W-1:0] SHIFT_LIMIT = 10'd25;

  // Codes in the target formats, magnitudes without the sign
  localparam [6:0] E4M3_NAN = 7'h7F;
  localparam [6:0] E4M3_MAX = 7'h7E;
  localparam [6:0] E5M2_NAN = 7'h7E;
  localparam [6:0] E5M2_INF = 7'h7C;
  localparam [6:0] E5M2_MAX = 7'h7B;
  localparam [14:0] BF16_NAN = 15'h7FC0;
  localparam [14:0] BF16_INF = 15'h7F80;
  localparam [14:0] BF16_MAX = 15'h7F7F;
  localparam [14:0] FP16_NAN = 15'h7E00;
  localparam [14:0] FP16_INF = 15'h7C00;
  localparam [14:0] FP16_MAX = 15'h7BFF;
  localparam [30:0] FP32_NAN = 31'h7FC0_0000;
  localparam [30:0] FP32_INF = 31'h7F80_0000;
  localparam [30:0] FP32_MAX = 31'h7F7F_FFFF;

  // ==========================================================================
  // Stage 1: classify, target exponent, align to the target precision
  // ==========================================================================

  wire sign = in_value[31];
  wire [EXP_W-1:0] exp_field = in_value[30:23];
  wire [FRAC_W-1:0] frac_field = in_value[22:0];

  // Subnormal inputs are read as zero
  wire is_zero = (exp_field == {EXP_W{1'b0}});
  wire is_special = (exp_field == {EXP_W{1'b1}});
  wire is_nan = is_special && (frac_field != {FRAC_W{1'b0}});
  wire is_inf = is_special && (frac_field == {FRAC_W{1'b0}});

  reg signed [TEXP_W-1:0] exp_adjust;
  reg [TEXP_W-1:0] frac_shift;

  always @(*) begin
    case (out_fmt)
      `KAY_FMT_E4M3: begin
        exp_adjust = E4M3_ADJUST;
        frac_shift = E4M3_FRAC_SHIFT;
      end
      `KAY_FMT_E5M2: begin
        exp_adjust = E5M2_ADJUST;
        frac_shift = E5M2_FRAC_SHIFT;
      end
      `KAY_FMT_BF16: begin
        exp_adjust = WIDE_ADJUST;
        frac_shift = BF16_FRAC_SHIFT;
      end
      `KAY_FMT_FP16: begin
        exp_adjust = FP16_ADJUST;
        frac_shift = FP16_FRAC_SHIFT;
      end
      default: begin
        exp_adjust = WIDE_ADJUST;
        frac_shift = FP32_FRAC_SHIFT;
      end
    endcase
  end

  // Biased exponent in the target, before rounding
  wire signed [TEXP_W-1:0] target_exp = $signed(
      {2'b00, exp_field}
  ) + {{3{out_scale[6]}}, out_scale} + exp_adjust;
  wire target_normal = (target_exp > 10'sd0);

  // Below the normal range the mantissa shifts one more place per step
  wire [TEXP_W-1:0] subnormal_shift = 10'd1 - target_exp;
  wire [TEXP_W-1:0] total_shift = target_normal ? frac_shift : frac_shift + subnormal_shift;
  wire [SHIFT_W-1:0] align_shift = (total_shift > SHIFT_LIMIT) ? SHIFT_LIMIT[SHIFT_W-1:0]
      : total_shift[SHIFT_W-1:0];

  wire [ALIGN_W-1:0] align_full = {1'b1, frac_field, 26'd0} >> align_shift;
  wire [FRAC_W-1:0] kept = align_full[ALIGN_W-2:26];
  wire unused_hidden = align_full[ALIGN_W-1];
  wire guard = align_full[25];
  wire sticky = |align_full[24:0];

  // Exponent and fraction packed for the target, so that a rounding carry
  // moves into the exponent. Subnormals keep a zero exponent field.
  wire [EXP_W-1:0] packed_exp = target_normal ? target_exp[EXP_W-1:0] : {EXP_W{1'b0}};
  reg [MAG_W-1:0] packed_mag;

  always @(*) begin
    case (out_fmt)
      `KAY_FMT_E4M3: packed_mag = {24'd0, packed_exp[3:0], kept[2:0]};
      `KAY_FMT_E5M2: packed_mag = {24'd0, packed_exp[4:0], kept[1:0]};
      `KAY_FMT_BF16: packed_mag = {16'd0, packed_exp, kept[6:0]};
      `KAY_FMT_FP16: packed_mag = {16'd0, packed_exp[4:0], kept[9:0]};
      default:       packed_mag = {packed_exp, kept[22:0]};
    endcase
  end

  wire overflow;

  kay_sat_check_elem u_sat_check (
      .in_magnitude(in_value[30:0]),
      .out_fmt     (out_fmt),
      .out_scale   (out_scale),
      .overflow    (overflow)
  );

  reg [MAG_W-1:0] s1_mag_reg;
  reg s1_guard_reg;
  reg s1_sticky_reg;
  reg s1_sign_reg;
  reg s1_zero_reg;
  reg s1_nan_reg;
  reg s1_inf_reg;
  reg s1_overflow_reg;

  always @(posedge clk) begin
    s1_mag_reg      <= packed_mag;
    s1_guard_reg    <= guard;
    s1_sticky_reg   <= sticky;
    s1_sign_reg     <= sign;
    s1_zero_reg     <= is_zero;
    s1_nan_reg      <= is_nan;
    s1_inf_reg      <= is_inf;
    s1_overflow_reg <= overflow;
  end

  // ==========================================================================
  // Stage 2: round, substitute special values
  // ==========================================================================

  wire round_up = s1_guard_reg && (s1_sticky_reg || s1_mag_reg[0]);
  wire [MAG_W-1:0] rounded_mag = s1_mag_reg + {{(MAG_W - 1) {1'b0}}, round_up};
  wire clamp = (stage_sat_policy == `KAY_SAT_CLAMP);

  reg [MAG_W-1:0] nan_mag;
  reg [MAG_W-1:0] inf_mag;
  reg [MAG_W-1:0] max_mag;

  // E4M3 has no infinity and takes NaN for it
  always @(*) begin
    case (stage_fmt)
      `KAY_FMT_E4M3: begin
        nan_mag = {24'd0, E4M3_NAN};
        inf_mag = {24'd0, E4M3_NAN};
        max_mag = {24'd0, E4M3_MAX};
      end
      `KAY_FMT_E5M2: begin
        nan_mag = {24'd0, E5M2_NAN};
        inf_mag = {24'd0, E5M2_INF};
        max_mag = {24'd0, E5M2_MAX};
      end
      `KAY_FMT_BF16: begin
        nan_mag = {16'd0, BF16_NAN};
        inf_mag = {16'd0, BF16_INF};
        max_mag = {16'd0, BF16_MAX};
      end
      `KAY_FMT_FP16: begin
        nan_mag = {16'd0, FP16_NAN};
        inf_mag = {16'd0, FP16_INF};
        max_mag = {16'd0, FP16_MAX};
      end
      default: begin
        nan_mag = FP32_NAN;
        inf_mag = FP32_INF;
        max_mag = FP32_MAX;
      end
    endcase
  end

  reg result_sign;
  reg [MAG_W-1:0] result_mag;

  // The NaN is positive whatever the input sign
  always @(*) begin
    result_sign = s1_sign_reg;
    if (s1_nan_reg) begin
      result_sign = 1'b0;
      result_mag  = nan_mag;
    end else if (s1_inf_reg) begin
      result_mag = inf_mag;
    end else if (s1_zero_reg) begin
      result_mag = {MAG_W{1'b0}};
    end else if (s1_overflow_reg) begin
      result_mag = clamp ? max_mag : inf_mag;
    end else begin
      result_mag = rounded_mag;
    end
  end

  reg [31:0] value;

  always @(*) begin
    case (stage_fmt)
      `KAY_FMT_E4M3, `KAY_FMT_E5M2: value = {24'd0, result_sign, result_mag[6:0]};
      `KAY_FMT_BF16, `KAY_FMT_FP16: value = {16'd0, result_sign, result_mag[14:0]};
      default: value = {result_sign, result_mag};
    endcase
  end

  assign out_value = value;
  assign out_overflow = s1_overflow_reg;

endmodule

`default_nettype wire
