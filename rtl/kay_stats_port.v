// ============================================================================
// kay_stats_port.v
// Sixteen saturating event counters of one port
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_stats_port (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     drop_valid,
    input  wire [`KAY_REASON_W-1:0] drop_reason,
    input  wire                     dec_valid,
    input  wire [`KAY_REASON_W-1:0] dec_outcome,
    input  wire                     ev_abort_sent,
    input  wire                     ev_result_sent,
    input  wire                     ev_nack_sent,
    input  wire                     ev_ecc_flagged,
    input  wire [`KAY_REASON_W-1:0] rd_index,
    output wire [             31:0] rd_data
);

  localparam COUNTERS = `KAY_PORT_COUNTERS;
  localparam COUNT_W = 32;

  // Event decode
  wire [COUNTERS-1:0] drop_hit = drop_valid ? (16'd1 << drop_reason) : 16'd0;
  wire [COUNTERS-1:0] dec_hit = dec_valid ? (16'd1 << dec_outcome) : 16'd0;
  wire [COUNTERS-1:0] egress_hit = {
    ev_ecc_flagged, ev_nack_sent, ev_result_sent, ev_abort_sent, 12'd0
  };

  wire [COUNTERS*COUNT_W-1:0] counts;

  // Events and clear, one cycle ahead of the counters
  reg clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= clear;
    end
  end

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_counter
      reg [        1:0] increment_reg;
      reg [COUNT_W-1:0] count_reg;

      // An ingress drop and a tracker decision can both land here
      always @(posedge clk) begin
        if (!rst_n) begin
          increment_reg <= 2'd0;
        end else begin
          increment_reg <= {1'b0, drop_hit[index]} + {1'b0, dec_hit[index]} +
              {1'b0, egress_hit[index]};
        end
      end

      wire [  COUNT_W:0] sum = {1'b0, count_reg} + {{(COUNT_W - 1) {1'b0}}, increment_reg};
      wire [COUNT_W-1:0] count_next = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];

      // Events in the clearing cycle count from zero
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (clear_reg) begin
          count_reg <= {{(COUNT_W - 2) {1'b0}}, increment_reg};
        end else if (|increment_reg) begin
          count_reg <= count_next;
        end
      end

      assign counts[index*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

  // Read select
  reg [COUNT_W-1:0] rd_data_reg;

  always @(posedge clk) begin
    rd_data_reg <= counts[rd_index*COUNT_W+:COUNT_W];
  end

  assign rd_data = rd_data_reg;

endmodule

`default_nettype wire
