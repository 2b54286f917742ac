// ============================================================================
// kay_upcast.v
// Widen and scale input elements to fp32
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_upcast #(
    parameter LANES = 128
) (
    input  wire                         clk,
    input  wire        [  LANES*32-1:0] in_data,
    input  wire        [`KAY_FMT_W-1:0] in_fmt,
    input  wire signed [           6:0] in_scale,
    input  wire        [           7:0] in_count,
    input  wire        [   LANES/4-1:0] in_scales,
    output wire        [  LANES*32-1:0] out_data,
    output wire                         out_range
);

  localparam COUNT_W = 9;

  wire [LANES*32-1:0] out_next;
  wire [   LANES-1:0] lane_range;
  reg  [LANES*32-1:0] out_data_reg;
  reg                 out_range_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [COUNT_W-1:0] LANE_INDEX = lane;
      localparam BLOCK = lane / `KAY_MX_BLOCK;

      // Narrow lanes sit in the low quarter or half of the bus
      kay_upcast_elem u_elem (
          .in_byte       (in_data[8*lane+7:8*lane]),
          .in_half       (in_data[16*lane+15:16*lane]),
          .in_word       (in_data[32*lane+31:32*lane]),
          .in_fmt        (in_fmt),
          .in_scale      (in_scale),
          .in_block_scale(in_scales[8*BLOCK+:8]),
          .lane_active   ({1'b0, in_count} > LANE_INDEX),
          .out_value     (out_next[32*lane+31:32*lane]),
          .out_range     (lane_range[lane])
      );
    end
  endgenerate

  always @(posedge clk) begin
    out_data_reg  <= out_next;
    out_range_reg <= |lane_range;
  end

  assign out_data  = out_data_reg;
  assign out_range = out_range_reg;

endmodule

`default_nettype wire
