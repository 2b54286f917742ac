// ============================================================================
// kay_sat_check.v
// Flags any lane that would overflow a scaled downcast
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_sat_check #(
    parameter LANES = 128
) (
    input  wire                         clk,
    input  wire        [  LANES*32-1:0] in_data,
    input  wire        [`KAY_FMT_W-1:0] out_fmt,
    input  wire signed [           6:0] out_scale,
    output wire                         saturated
);

  wire [LANES-1:0] lane_overflow;
  wire [LANES-1:0] unused_sign;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // The sign never affects overflow
      assign unused_sign[lane] = in_data[32*lane+31];

      kay_sat_check_elem u_elem (
          .in_magnitude(in_data[32*lane+30:32*lane]),
          .out_fmt(out_fmt),
          .out_scale(out_scale),
          .overflow(lane_overflow[lane])
      );
    end
  endgenerate

  reg saturated_reg;

  always @(posedge clk) begin
    saturated_reg <= |lane_overflow;
  end

  assign saturated = saturated_reg;

endmodule

`default_nettype wire
