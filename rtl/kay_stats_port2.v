// ============================================================================
// kay_stats_port2.v
// Second set of per-port counters, tree traffic
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_stats_port2 (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     ev_partial_sent,
    input  wire                     ev_ack_sent,
    input  wire                     ev_status_sent,
    input  wire                     ev_replay_sent,
    input  wire                     parent_nack,
    input  wire                     uplink_left,
    input  wire [`KAY_REASON_W-1:0] rd_index,
    output wire [             31:0] rd_data
);

  localparam COUNTERS = `KAY_PORT_COUNTERS2;
  localparam COUNT_W = 32;

  wire [COUNTERS-1:0] hit = {
    uplink_left, parent_nack, ev_replay_sent, ev_status_sent, ev_ack_sent, ev_partial_sent
  };

  wire [COUNTERS*COUNT_W-1:0] counts;

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_counter
      reg  [COUNT_W-1:0] count_reg;

      wire [  COUNT_W:0] sum = {1'b0, count_reg} + {{COUNT_W{1'b0}}, hit[index]};

      // Events in the clearing cycle count from zero
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (clear) begin
          count_reg <= {{(COUNT_W - 1) {1'b0}}, hit[index]};
        end else if (hit[index] && !sum[COUNT_W]) begin
          count_reg <= sum[COUNT_W-1:0];
        end
      end

      assign counts[index*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

  // Read select, counters past the set read as zero
  reg [COUNT_W-1:0] rd_data_reg;
  integer select;

  always @(posedge clk) begin
    rd_data_reg <= {COUNT_W{1'b0}};
    for (select = 0; select < COUNTERS; select = select + 1) begin
      if ({28'd0, rd_index} == select) begin
        rd_data_reg <= counts[select*COUNT_W+:COUNT_W];
      end
    end
  end

  assign rd_data = rd_data_reg;

endmodule

`default_nettype wire
