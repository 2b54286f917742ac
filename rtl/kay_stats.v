// ============================================================================
// kay_stats.v
// Per-port event counters and ECC error counters
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_stats #(
    parameter PORTS       = 8,
    parameter ECC_SOURCES = 2 * PORTS
) (
    input wire clk,
    input wire rst_n,

    // Events
    input wire [              PORTS-1:0] drop_valid,
    input wire [PORTS*`KAY_REASON_W-1:0] drop_reason,
    input wire                           dec_valid,
    input wire [        `KAY_PORT_W-1:0] dec_port,
    input wire [      `KAY_REASON_W-1:0] dec_outcome,
    input wire [              PORTS-1:0] ev_abort_sent,
    input wire [              PORTS-1:0] ev_result_sent,
    input wire [              PORTS-1:0] ev_nack_sent,
    input wire [              PORTS-1:0] ev_ecc_flagged,
    input wire [        ECC_SOURCES-1:0] ecc_corr,
    input wire [        ECC_SOURCES-1:0] ecc_uncorr,

    // Host side
    input  wire                     clear,
    input  wire [  `KAY_PORT_W-1:0] rd_port,
    input  wire [`KAY_REASON_W-1:0] rd_index,
    output wire [             31:0] rd_data,
    output wire [             31:0] ecc_corr_count,
    output wire [             31:0] ecc_uncorr_count,
    output wire                     ecc_corr_seen,
    output wire                     ecc_uncorr_seen
);

  localparam COUNT_W = 32;
  localparam ONES_W = $clog2(ECC_SOURCES + 1);

  // ==========================================================================
  // Input registers
  // ==========================================================================

  reg [              PORTS-1:0] drop_valid_reg;
  reg [PORTS*`KAY_REASON_W-1:0] drop_reason_reg;
  reg                           dec_valid_reg;
  reg [        `KAY_PORT_W-1:0] dec_port_reg;
  reg [      `KAY_REASON_W-1:0] dec_outcome_reg;
  reg [              PORTS-1:0] ev_abort_sent_reg;
  reg [              PORTS-1:0] ev_result_sent_reg;
  reg [              PORTS-1:0] ev_nack_sent_reg;
  reg [              PORTS-1:0] ev_ecc_flagged_reg;
  reg [        ECC_SOURCES-1:0] ecc_corr_reg;
  reg [        ECC_SOURCES-1:0] ecc_uncorr_reg;
  reg                           clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_reg     <= {PORTS{1'b0}};
      dec_valid_reg      <= 1'b0;
      ev_abort_sent_reg  <= {PORTS{1'b0}};
      ev_result_sent_reg <= {PORTS{1'b0}};
      ev_nack_sent_reg   <= {PORTS{1'b0}};
      ev_ecc_flagged_reg <= {PORTS{1'b0}};
      ecc_corr_reg       <= {ECC_SOURCES{1'b0}};
      ecc_uncorr_reg     <= {ECC_SOURCES{1'b0}};
      clear_reg          <= 1'b0;
    end else begin
      drop_valid_reg     <= drop_valid;
      dec_valid_reg      <= dec_valid;
      ev_abort_sent_reg  <= ev_abort_sent;
      ev_result_sent_reg <= ev_result_sent;
      ev_nack_sent_reg   <= ev_nack_sent;
      ev_ecc_flagged_reg <= ev_ecc_flagged;
      ecc_corr_reg       <= ecc_corr;
      ecc_uncorr_reg     <= ecc_uncorr;
      clear_reg          <= clear;
    end
  end

  always @(posedge clk) begin
    drop_reason_reg <= drop_reason;
    dec_port_reg    <= dec_port;
    dec_outcome_reg <= dec_outcome;
  end

  // ==========================================================================
  // Port counters
  // ==========================================================================

  wire [PORTS*COUNT_W-1:0] port_rd_data;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam [`KAY_PORT_W-1:0] PORT_ID = port;

      kay_stats_port u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear         (clear_reg),
          .drop_valid    (drop_valid_reg[port]),
          .drop_reason   (drop_reason_reg[port*`KAY_REASON_W+:`KAY_REASON_W]),
          .dec_valid     (dec_valid_reg && (dec_port_reg == PORT_ID)),
          .dec_outcome   (dec_outcome_reg),
          .ev_abort_sent (ev_abort_sent_reg[port]),
          .ev_result_sent(ev_result_sent_reg[port]),
          .ev_nack_sent  (ev_nack_sent_reg[port]),
          .ev_ecc_flagged(ev_ecc_flagged_reg[port]),
          .rd_index      (rd_index),
          .rd_data       (port_rd_data[port*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  // Port select, one cycle behind the counter select
  reg     [`KAY_PORT_W-1:0] rd_port_reg;
  reg     [    COUNT_W-1:0] rd_data_reg;
  reg     [    COUNT_W-1:0] port_select;
  integer                   select_port;

  always @(*) begin
    port_select = {COUNT_W{1'b0}};
    for (select_port = 0; select_port < PORTS; select_port = select_port + 1) begin
      if ({29'd0, rd_port_reg} == select_port) begin
        port_select = port_rd_data[select_port*COUNT_W+:COUNT_W];
      end
    end
  end

  always @(posedge clk) begin
    rd_port_reg <= rd_port;
    rd_data_reg <= port_select;
  end

  assign rd_data = rd_data_reg;

  // ==========================================================================
  // ECC counters
  // ==========================================================================

  reg [ONES_W-1:0] corr_ones;
  reg [ONES_W-1:0] uncorr_ones;
  integer ones_port;

  always @(*) begin
    corr_ones   = {ONES_W{1'b0}};
    uncorr_ones = {ONES_W{1'b0}};
    for (ones_port = 0; ones_port < ECC_SOURCES; ones_port = ones_port + 1) begin
      corr_ones   = corr_ones + {{(ONES_W - 1) {1'b0}}, ecc_corr_reg[ones_port]};
      uncorr_ones = uncorr_ones + {{(ONES_W - 1) {1'b0}}, ecc_uncorr_reg[ones_port]};
    end
  end

  // Pulse counts and clear, one cycle ahead of the counters
  reg [ONES_W-1:0] corr_ones_reg;
  reg [ONES_W-1:0] uncorr_ones_reg;
  reg              ecc_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_ones_reg   <= {ONES_W{1'b0}};
      uncorr_ones_reg <= {ONES_W{1'b0}};
      ecc_clear_reg   <= 1'b0;
    end else begin
      corr_ones_reg   <= corr_ones;
      uncorr_ones_reg <= uncorr_ones;
      ecc_clear_reg   <= clear_reg;
    end
  end

  reg [COUNT_W-1:0] corr_count_reg;
  reg [COUNT_W-1:0] uncorr_count_reg;

  wire [  COUNT_W:0] corr_sum = {1'b0, corr_count_reg} +
                                {{(COUNT_W + 1 - ONES_W) {1'b0}}, corr_ones_reg};
  wire [  COUNT_W:0] uncorr_sum = {1'b0, uncorr_count_reg} +
                                  {{(COUNT_W + 1 - ONES_W) {1'b0}}, uncorr_ones_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_count_reg   <= {COUNT_W{1'b0}};
      uncorr_count_reg <= {COUNT_W{1'b0}};
    end else if (ecc_clear_reg) begin
      corr_count_reg   <= {{(COUNT_W - ONES_W) {1'b0}}, corr_ones_reg};
      uncorr_count_reg <= {{(COUNT_W - ONES_W) {1'b0}}, uncorr_ones_reg};
    end else begin
      corr_count_reg   <= corr_sum[COUNT_W] ? {COUNT_W{1'b1}} : corr_sum[COUNT_W-1:0];
      uncorr_count_reg <= uncorr_sum[COUNT_W] ? {COUNT_W{1'b1}} : uncorr_sum[COUNT_W-1:0];
    end
  end

  assign ecc_corr_count   = corr_count_reg;
  assign ecc_uncorr_count = uncorr_count_reg;
  assign ecc_corr_seen    = |ecc_corr_reg;
  assign ecc_uncorr_seen  = |ecc_uncorr_reg;

endmodule

`default_nettype wire
