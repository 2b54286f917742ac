// ============================================================================
// kay_upcast_checker.sv
// Assertions and cover points for the upcast of a lane
// ============================================================================

`include "kay_defs.vh"

module kay_upcast_checker #(
    parameter int LANES = 128
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [`KAY_FMT_W-1:0] in_fmt,
    input logic [           7:0] in_count,
    input logic [   LANES/4-1:0] in_scales,
    input logic [  LANES*32-1:0] out_next,
    input logic [     LANES-1:0] lane_range,
    input logic                  out_range
);

  localparam logic [31:0] DEFAULT_NAN = 32'h7FC0_0000;
  localparam logic [30:0] LARGEST_FINITE = 31'h7F7F_FFFF;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The upcast works on every cycle's stage registers, which have no reset,
  // so only the rows that the lane issued are checked
  wire checked = in_valid && !$isunknown({in_fmt, in_count, in_scales, out_next, lane_range});
  wire is_mx = (in_fmt == `KAY_FMT_MX_E4M3) || (in_fmt == `KAY_FMT_MX_E5M2);
  wire is_wide = (in_fmt == `KAY_FMT_FP32);

  logic [LANES-1:0] active;
  logic [LANES-1:0] cleared;
  logic [LANES-1:0] zero;
  logic [LANES-1:0] largest;
  logic [LANES-1:0] default_nan;
  logic [LANES-1:0] odd;
  logic [LANES-1:0] scale_nan;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      active[lane] = (lane < in_count);
      cleared[lane] = (out_next[32*lane+:32] == 32'd0);
      zero[lane] = (out_next[32*lane+:31] == 31'd0);
      largest[lane] = (out_next[32*lane+:31] == LARGEST_FINITE);
      default_nan[lane] = (out_next[32*lane+:32] == DEFAULT_NAN);
      odd[lane] = (out_next[32*lane+23+:8] inside {8'h00, 8'hFF}) &&
                  (out_next[32*lane+:23] != 23'd0) && !default_nan[lane];
      scale_nan[lane] = is_mx && (in_scales[8*(lane/`KAY_MX_BLOCK)+:8] == 8'hFF);
    end
  end

  // Range flag
  a_range_registered :
  assert property (checked |=> out_range == $past(|lane_range))
  else $error("%m: range flag differs from the lane flags of the row");

  a_range_format :
  assert property (checked && (lane_range != '0) |->
                   in_fmt inside {`KAY_FMT_BF16, `KAY_FMT_MX_E4M3, `KAY_FMT_MX_E5M2})
  else $error("%m: range flag from format %0d", in_fmt);

  a_range_value :
  assert property (checked |-> (lane_range & ~(active & (zero | largest))) == '0)
  else $error("%m: range flags %h on lanes that are not flushed or clamped", lane_range);

  // Lane results
  a_inactive_zero :
  assert property (checked |-> (~active & ~cleared) == '0)
  else $error("%m: a lane past count %0d is not zero", in_count);

  a_narrow_encoding :
  assert property (checked && !is_wide |-> odd == '0)
  else $error("%m: subnormal or other NaN than the default from format %0d", in_fmt);

  a_scale_nan :
  assert property (checked |-> (scale_nan & active & ~default_nan) == '0)
  else $error("%m: an element of a block with scale 255 is not the default NaN");

  // Range causes and the E8M0 NaN
  c_upcast_flush :
  cover property (checked && (lane_range & zero) != '0);

  c_upcast_clamp :
  cover property (checked && (lane_range & largest) != '0);

  c_upcast_scale_nan :
  cover property (checked && (scale_nan & active) != '0);

endmodule

bind kay_lane kay_upcast_checker #(
    .LANES(LANES)
) u_upcast_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (s1_valid_reg),
    .in_fmt    (s1_fmt_reg),
    .in_count  (s1_in_count_reg),
    .in_scales (upcast_scales),
    .out_next  (u_upcast.out_next),
    .lane_range(u_upcast.lane_range),
    .out_range (upcast_range)
);
