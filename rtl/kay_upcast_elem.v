// ============================================================================
// kay_upcast_elem.v
// One lane of the widening to fp32
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_upcast_elem (
    input  wire        [           7:0] in_byte,
    input  wire        [          15:0] in_half,
    input  wire        [          31:0] in_word,
    input  wire        [`KAY_FMT_W-1:0] in_fmt,
    input  wire signed [           6:0] in_scale,
    input  wire        [           7:0] in_block_scale,
    input  wire                         lane_active,
    output wire        [          31:0] out_value,
    output wire                         out_range
);

  localparam FRAC_W = 23;
  localparam EXP_W = 8;
  localparam UNBIASED_W = 9;
  localparam SUM_W = 10;
  localparam HALF_MANT_W = 10;

  localparam [31:0] DEFAULT_NAN = 32'h7FC0_0000;
  localparam [30:0] LARGEST_FINITE = 31'h7F7F_FFFF;
  localparam [EXP_W-1:0] EXP_ALL_ONES = {EXP_W{1'b1}};
  localparam [EXP_W-1:0] SCALE_NAN = 8'd255;
  localparam signed [UNBIASED_W-1:0] E4M3_BIAS = 9'sd7;
  localparam signed [UNBIASED_W-1:0] E5M2_BIAS = 9'sd15;
  localparam signed [UNBIASED_W-1:0] BF16_BIAS = 9'sd127;
  localparam signed [UNBIASED_W-1:0] FP16_BIAS = 9'sd15;
  localparam signed [UNBIASED_W-1:0] BF16_SUBNORMAL = -9'sd136;
  localparam signed [UNBIASED_W-1:0] FP16_SUBNORMAL = -9'sd24;
  localparam [EXP_W-1:0] FP32_BIAS = 8'd127;
  localparam signed [SUM_W-1:0] LOWEST_BIASED = 10'sd1;
  localparam signed [SUM_W-1:0] HIGHEST_BIASED = 10'sd254;

  integer position;

  // ==========================================================================
  // E4M3 decode
  // ==========================================================================

  wire e4m3_sign = in_byte[7];
  wire [3:0] e4m3_exp = in_byte[6:3];
  wire [2:0] e4m3_mant = in_byte[2:0];
  wire e4m3_nan = (e4m3_exp == 4'hF) && (e4m3_mant == 3'h7);
  wire e4m3_zero = (e4m3_exp == 4'h0) && (e4m3_mant == 3'h0);

  reg signed [UNBIASED_W-1:0] e4m3_unbiased;
  reg [FRAC_W-1:0] e4m3_frac;

  // Subnormals are normalized on the leading one of the mantissa
  always @(*) begin
    if (e4m3_exp != 4'h0) begin
      e4m3_unbiased = $signed({5'd0, e4m3_exp}) - E4M3_BIAS;
      e4m3_frac = {e4m3_mant, 20'd0};
    end else if (e4m3_mant[2]) begin
      e4m3_unbiased = -9'sd7;
      e4m3_frac = {e4m3_mant[1:0], 21'd0};
    end else if (e4m3_mant[1]) begin
      e4m3_unbiased = -9'sd8;
      e4m3_frac = {e4m3_mant[0], 22'd0};
    end else begin
      e4m3_unbiased = -9'sd9;
      e4m3_frac = {FRAC_W{1'b0}};
    end
  end

  // ==========================================================================
  // E5M2 decode
  // ==========================================================================

  wire e5m2_sign = in_byte[7];
  wire [4:0] e5m2_exp = in_byte[6:2];
  wire [1:0] e5m2_mant = in_byte[1:0];
  wire e5m2_special = (e5m2_exp == 5'h1F);
  wire e5m2_nan = e5m2_special && (e5m2_mant != 2'h0);
  wire e5m2_inf = e5m2_special && (e5m2_mant == 2'h0);
  wire e5m2_zero = (e5m2_exp == 5'h0) && (e5m2_mant == 2'h0);

  reg signed [UNBIASED_W-1:0] e5m2_unbiased;
  reg [FRAC_W-1:0] e5m2_frac;

  always @(*) begin
    if (e5m2_exp != 5'h0) begin
      e5m2_unbiased = $signed({4'd0, e5m2_exp}) - E5M2_BIAS;
      e5m2_frac = {e5m2_mant, 21'd0};
    end else if (e5m2_mant[1]) begin
      e5m2_unbiased = -9'sd15;
      e5m2_frac = {e5m2_mant[0], 22'd0};
    end else begin
      e5m2_unbiased = -9'sd16;
      e5m2_frac = {FRAC_W{1'b0}};
    end
  end

  // ==========================================================================
  // 16-bit decode
  // ==========================================================================

  // BF16 and FP16 share one decoder, with the seven bf16 mantissa bits
  // placed at the top of the ten fp16 ones.
  wire is_bf16 = (in_fmt == `KAY_FMT_BF16);
  wire is_fp16 = (in_fmt == `KAY_FMT_FP16);

  wire half_sign = in_half[15];
  wire [EXP_W-1:0] half_exp = is_bf16 ? in_half[14:7] : {3'd0, in_half[14:10]};
  wire [HALF_MANT_W-1:0] half_mant = is_bf16 ? {in_half[6:0], 3'd0} : in_half[9:0];
  wire half_special = is_bf16 ? (in_half[14:7] == 8'hFF) : (in_half[14:10] == 5'h1F);
  wire half_nan = half_special && (half_mant != 10'h0);
  wire half_inf = half_special && (half_mant == 10'h0);
  wire half_zero = (half_exp == 8'h0) && (half_mant == 10'h0);

  wire signed [UNBIASED_W-1:0] half_bias = is_bf16 ? BF16_BIAS : FP16_BIAS;

  reg signed [UNBIASED_W-1:0] half_unbiased;
  reg [HALF_MANT_W-1:0] half_norm;

  // A subnormal's leading one at bit k is worth 2^(k-136) in bf16 and
  // 2^(k-24) in fp16
  always @(*) begin
    if (half_exp != 8'h0) begin
      half_unbiased = $signed({1'b0, half_exp}) - half_bias;
      half_norm = half_mant;
    end else begin
      half_unbiased = is_bf16 ? BF16_SUBNORMAL : FP16_SUBNORMAL;
      half_norm = {HALF_MANT_W{1'b0}};
      for (position = 0; position < HALF_MANT_W; position = position + 1) begin
        if (half_mant[position]) begin
          half_unbiased = is_bf16 ? BF16_SUBNORMAL + position[UNBIASED_W-1:0]
                                  : FP16_SUBNORMAL + position[UNBIASED_W-1:0];
          half_norm = half_mant << (HALF_MANT_W - position);
        end
      end
    end
  end

  wire [FRAC_W-1:0] half_frac = {half_norm, {(FRAC_W - HALF_MANT_W) {1'b0}}};

  // ==========================================================================
  // Element select
  // ==========================================================================

  wire is_mx = (in_fmt == `KAY_FMT_MX_E4M3) || (in_fmt == `KAY_FMT_MX_E5M2);
  wire is_e4m3 = (in_fmt == `KAY_FMT_E4M3) || (in_fmt == `KAY_FMT_MX_E4M3);
  wire is_e5m2 = (in_fmt == `KAY_FMT_E5M2) || (in_fmt == `KAY_FMT_MX_E5M2);
  wire is_fp8 = is_e4m3 || is_e5m2;

  wire fp8_sign = is_e4m3 ? e4m3_sign : e5m2_sign;
  wire fp8_nan = is_e4m3 ? e4m3_nan : e5m2_nan;
  wire fp8_inf = !is_e4m3 && e5m2_inf;
  wire fp8_zero = is_e4m3 ? e4m3_zero : e5m2_zero;
  wire signed [UNBIASED_W-1:0] fp8_unbiased = is_e4m3 ? e4m3_unbiased : e5m2_unbiased;
  wire [FRAC_W-1:0] fp8_frac = is_e4m3 ? e4m3_frac : e5m2_frac;

  wire is_half = is_bf16 || is_fp16;
  wire elem_sign = is_half ? half_sign : fp8_sign;
  wire elem_nan = is_half ? half_nan : fp8_nan;
  wire elem_inf = is_half ? half_inf : fp8_inf;
  wire elem_zero = is_half ? half_zero : fp8_zero;
  wire signed [UNBIASED_W-1:0] elem_unbiased = is_half ? half_unbiased : fp8_unbiased;
  wire [FRAC_W-1:0] elem_frac = is_half ? half_frac : fp8_frac;

  // ==========================================================================
  // Scale and range
  // ==========================================================================

  // The block scale S stands for 2^(S-127), so S takes the place of the
  // fp32 bias and one add forms the biased exponent.
  wire [EXP_W-1:0] scale_base = is_mx ? in_block_scale : FP32_BIAS;
  wire signed [SUM_W-1:0] scale_biased = {{(SUM_W - 7) {in_scale[6]}}, in_scale} + $signed(
      {2'b00, scale_base}
  );
  wire signed [SUM_W-1:0] biased = {elem_unbiased[UNBIASED_W-1], elem_unbiased} + scale_biased;

  wire flush = (biased < LOWEST_BIASED);
  wire clamp = (biased > HIGHEST_BIASED);
  wire block_nan = is_mx && (in_block_scale == SCALE_NAN);
  wire finite = !block_nan && !elem_nan && !elem_inf && !elem_zero;

  reg [31:0] narrow_value;

  always @(*) begin
    if (block_nan || elem_nan) begin
      narrow_value = DEFAULT_NAN;
    end else if (elem_inf) begin
      narrow_value = {elem_sign, EXP_ALL_ONES, {FRAC_W{1'b0}}};
    end else if (elem_zero || flush) begin
      narrow_value = {elem_sign, 31'd0};
    end else if (clamp) begin
      narrow_value = {elem_sign, LARGEST_FINITE};
    end else begin
      narrow_value = {elem_sign, biased[EXP_W-1:0], elem_frac};
    end
  end

  // fp32 partials and results between engines pass unscaled
  wire is_wide = !is_fp8 && !is_half;

  assign out_value = !lane_active ? 32'd0 : is_wide ? in_word : narrow_value;
  assign out_range = lane_active && !is_wide && finite && (flush || clamp);

endmodule

`default_nettype wire
