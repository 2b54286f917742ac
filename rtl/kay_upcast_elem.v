// ============================================================================
// kay_upcast_elem.v
// One lane of the fp8 to fp32 widening
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_upcast_elem (
    input  wire        [           7:0] in_byte,
    input  wire        [          15:0] in_half,
    input  wire        [          31:0] in_word,
    input  wire        [`KAY_FMT_W-1:0] in_fmt,
    input  wire signed [           6:0] in_scale,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [           7:0] in_block_scale,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         lane_active,
    output wire        [          31:0] out_value,
    output wire                         out_range
);

  localparam FRAC_W = 23;
  localparam EXP_W = 8;
  localparam UNBIASED_W = 8;

  localparam [31:0] DEFAULT_NAN = 32'h7FC0_0000;
  localparam [EXP_W-1:0] EXP_ALL_ONES = {EXP_W{1'b1}};
  localparam signed [UNBIASED_W-1:0] E4M3_BIAS = 8'sd7;
  localparam signed [UNBIASED_W-1:0] E5M2_BIAS = 8'sd15;
  localparam [EXP_W-1:0] FP32_BIAS = 8'd127;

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
      e4m3_unbiased = $signed({4'd0, e4m3_exp}) - E4M3_BIAS;
      e4m3_frac = {e4m3_mant, 20'd0};
    end else if (e4m3_mant[2]) begin
      e4m3_unbiased = -8'sd7;
      e4m3_frac = {e4m3_mant[1:0], 21'd0};
    end else if (e4m3_mant[1]) begin
      e4m3_unbiased = -8'sd8;
      e4m3_frac = {e4m3_mant[0], 22'd0};
    end else begin
      e4m3_unbiased = -8'sd9;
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
      e5m2_unbiased = $signed({3'd0, e5m2_exp}) - E5M2_BIAS;
      e5m2_frac = {e5m2_mant, 21'd0};
    end else if (e5m2_mant[1]) begin
      e5m2_unbiased = -8'sd15;
      e5m2_frac = {e5m2_mant[0], 22'd0};
    end else begin
      e5m2_unbiased = -8'sd16;
      e5m2_frac = {FRAC_W{1'b0}};
    end
  end

  // ==========================================================================
  // Scale and select
  // ==========================================================================

  wire is_e4m3 = (in_fmt == `KAY_FMT_E4M3);
  wire is_e5m2 = (in_fmt == `KAY_FMT_E5M2);
  wire is_bf16 = (in_fmt == `KAY_FMT_BF16);

  wire fp8_sign = is_e4m3 ? e4m3_sign : e5m2_sign;
  wire fp8_nan = is_e4m3 ? e4m3_nan : e5m2_nan;
  wire fp8_inf = !is_e4m3 && e5m2_inf;
  wire fp8_zero = is_e4m3 ? e4m3_zero : e5m2_zero;
  wire signed [UNBIASED_W-1:0] fp8_unbiased = is_e4m3 ? e4m3_unbiased : e5m2_unbiased;
  wire [FRAC_W-1:0] fp8_frac = is_e4m3 ? e4m3_frac : e5m2_frac;

  // The scale range keeps every result inside the normal fp32 exponents, so
  // the biased exponent is formed modulo 256.
  wire [EXP_W-1:0] fp8_biased = fp8_unbiased + {in_scale[6], in_scale} + FP32_BIAS;

  reg [31:0] fp8_value;

  always @(*) begin
    if (fp8_nan) begin
      fp8_value = DEFAULT_NAN;
    end else if (fp8_inf) begin
      fp8_value = {fp8_sign, EXP_ALL_ONES, {FRAC_W{1'b0}}};
    end else if (fp8_zero) begin
      fp8_value = {fp8_sign, 31'd0};
    end else begin
      fp8_value = {fp8_sign, fp8_biased, fp8_frac};
    end
  end

  // Wide formats pass unscaled
  wire [31:0] wide_value = is_bf16 ? {in_half, 16'd0} : in_word;
  wire is_wide = !is_e4m3 && !is_e5m2;

  assign out_value = !lane_active ? 32'd0 : is_wide ? wide_value : fp8_value;
  assign out_range = 1'b0;

endmodule

`default_nettype wire
