// ============================================================================
// kay_sat_check_elem.v
// Per-lane overflow compare for a scaled downcast
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_sat_check_elem (
    input  wire        [          30:0] in_magnitude,
    input  wire        [`KAY_FMT_W-1:0] out_fmt,
    input  wire signed [           6:0] out_scale,
    output wire                         overflow
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SUM_W = 10;

  // Thresholds on the scaled magnitude, as biased fp32 exponent and fraction.
  // A lane overflows when above the exponent, or at it with at least the
  // fraction. FP32 can only overflow on the exponent, so its fraction limit is
  // out of reach.
  localparam signed [SUM_W-1:0] E4M3_EXP = 10'sd135;
  localparam signed [SUM_W-1:0] E5M2_EXP = 10'sd142;
  localparam signed [SUM_W-1:0] FP16_EXP = 10'sd142;
  localparam signed [SUM_W-1:0] BF16_EXP = 10'sd254;
  localparam signed [SUM_W-1:0] FP32_EXP = 10'sd254;
  localparam [FRAC_W:0] E4M3_FRAC = 24'h68_0001;
  localparam [FRAC_W:0] E5M2_FRAC = 24'h70_0000;
  localparam [FRAC_W:0] FP16_FRAC = 24'h7F_F000;
  localparam [FRAC_W:0] BF16_FRAC = 24'h7F_8000;
  localparam [FRAC_W:0] FP32_FRAC = 24'h80_0000;

  wire [EXP_W-1:0] exp_field = in_magnitude[30:23];
  wire [FRAC_W-1:0] frac_field = in_magnitude[22:0];
  wire finite_nonzero = (exp_field != {EXP_W{1'b0}}) && (exp_field != {EXP_W{1'b1}});

  wire signed [SUM_W-1:0] scaled_exp = $signed({2'b00, exp_field}) + {{3{out_scale[6]}}, out_scale};

  reg signed [SUM_W-1:0] limit_exp;
  reg [FRAC_W:0] limit_frac;

  always @(*) begin
    case (out_fmt)
      `KAY_FMT_E4M3: begin
        limit_exp  = E4M3_EXP;
        limit_frac = E4M3_FRAC;
      end
      `KAY_FMT_E5M2: begin
        limit_exp  = E5M2_EXP;
        limit_frac = E5M2_FRAC;
      end
      `KAY_FMT_FP16: begin
        limit_exp  = FP16_EXP;
        limit_frac = FP16_FRAC;
      end
      `KAY_FMT_BF16: begin
        limit_exp  = BF16_EXP;
        limit_frac = BF16_FRAC;
      end
      default: begin
        limit_exp  = FP32_EXP;
        limit_frac = FP32_FRAC;
      end
    endcase
  end

  wire above_exp = (scaled_exp > limit_exp);
  wire at_exp = (scaled_exp == limit_exp);
  wire frac_reached = ({1'b0, frac_field} >= limit_frac);

  assign overflow = finite_nonzero && (above_exp || (at_exp && frac_reached));

endmodule

`default_nettype wire
