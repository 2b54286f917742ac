// ============================================================================
// kay_upcast.v
// Widen and scale input elements to fp32
// ============================================================================

`default_nettype none

module kay_upcast #(
    parameter LANES = 128
) (
    input  wire                       clk,
    input  wire        [LANES*32-1:0] in_data,
    input  wire        [         1:0] in_fmt,
    input  wire signed [         6:0] in_scale,
    input  wire        [         7:0] in_count,
    output wire        [LANES*32-1:0] out_data
);

  localparam COUNT_W = 9;

  wire [LANES*32-1:0] out_next;
  reg  [LANES*32-1:0] out_data_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [COUNT_W-1:0] LANE_INDEX = lane;

      // Narrow lanes sit in the low quarter or half of the bus
      kay_upcast_elem u_elem (
          .in_byte    (in_data[8*lane+7:8*lane]),
          .in_half    (in_data[16*lane+15:16*lane]),
          .in_word    (in_data[32*lane+31:32*lane]),
          .in_fmt     (in_fmt),
          .in_scale   (in_scale),
          .lane_active({1'b0, in_count} > LANE_INDEX),
          .out_value  (out_next[32*lane+31:32*lane])
      );
    end
  endgenerate

  always @(posedge clk) begin
    out_data_reg <= out_next;
  end

  assign out_data = out_data_reg;

endmodule

`default_nettype wire
