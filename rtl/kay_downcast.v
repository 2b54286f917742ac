// ============================================================================
// kay_downcast.v
// Scale and round fp32 elements to the output format
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_downcast #(
    parameter LANES = 128
) (
    input  wire                         clk,
    input  wire        [  LANES*32-1:0] in_data,
    input  wire        [`KAY_FMT_W-1:0] out_fmt,
    input  wire signed [           6:0] out_scale,
    input  wire                         sat_policy,
    output wire        [  LANES*32-1:0] out_data,
    output wire                         out_overflow
);

  reg  [`KAY_FMT_W-1:0] s1_fmt_reg;
  reg                   s1_sat_policy_reg;

  wire [  LANES*32-1:0] lane_value;
  wire [     LANES-1:0] lane_overflow;
  wire [  LANES*32-1:0] e4m3_or_e5m2_bus;
  wire [  LANES*32-1:0] bf16_bus;

  always @(posedge clk) begin
    s1_fmt_reg        <= out_fmt;
    s1_sat_policy_reg <= sat_policy;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kay_downcast_elem u_elem (
          .clk             (clk),
          .in_value        (in_data[32*lane+31:32*lane]),
          .out_fmt         (out_fmt),
          .out_scale       (out_scale),
          .stage_fmt       (s1_fmt_reg),
          .stage_sat_policy(s1_sat_policy_reg),
          .out_value       (lane_value[32*lane+31:32*lane]),
          .out_overflow    (lane_overflow[lane])
      );

      assign e4m3_or_e5m2_bus[8*lane+7:8*lane] = lane_value[32*lane+7:32*lane];
      assign bf16_bus[16*lane+15:16*lane] = lane_value[32*lane+15:32*lane];
    end
  endgenerate

  // Packing
  assign e4m3_or_e5m2_bus[LANES*32-1:LANES*8] = {(LANES * 24) {1'b0}};
  assign bf16_bus[LANES*32-1:LANES*16] = {(LANES * 16) {1'b0}};

  reg [LANES*32-1:0] out_data_reg;
  reg [LANES*32-1:0] out_data_next;
  reg                out_overflow_reg;

  always @(*) begin
    case (s1_fmt_reg)
      `KAY_FMT_E4M3, `KAY_FMT_E5M2: out_data_next = e4m3_or_e5m2_bus;
      `KAY_FMT_BF16, `KAY_FMT_FP16: out_data_next = bf16_bus;
      default: out_data_next = lane_value;
    endcase
  end

  always @(posedge clk) begin
    out_data_reg     <= out_data_next;
    out_overflow_reg <= |lane_overflow;
  end

  assign out_data     = out_data_reg;
  assign out_overflow = out_overflow_reg;

endmodule

`default_nettype wire
