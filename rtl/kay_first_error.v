// ============================================================================
// kay_first_error.v
// First-error capture behind ERR_INFO and ERR_CHUNK
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_first_error #(
    parameter PORTS = 8
) (
    input wire clk,
    input wire rst_n,

    // Registered error sources
    input wire [              PORTS-1:0] drop_valid,
    input wire [PORTS*`KAY_REASON_W-1:0] drop_reason,
    input wire [ PORTS*`KAY_GROUP_W-1:0] drop_group,
    input wire [ PORTS*`KAY_CHUNK_W-1:0] drop_chunk,
    input wire [            PORTS*8-1:0] drop_rank,
    input wire                           dec_valid,
    input wire [        `KAY_PORT_W-1:0] dec_port,
    input wire [      `KAY_REASON_W-1:0] dec_outcome,
    input wire [       `KAY_GROUP_W-1:0] dec_group,
    input wire [       `KAY_CHUNK_W-1:0] dec_chunk,
    input wire [        `KAY_RANK_W-1:0] dec_rank,
    input wire [            2*PORTS-1:0] ecc_uncorr,
    input wire                           tree_valid,
    input wire [       `KAY_GROUP_W-1:0] tree_group,
    input wire [       `KAY_CHUNK_W-1:0] tree_chunk,

    // Host side
    input  wire        clear,
    output wire [31:0] err_info,
    output wire [15:0] err_chunk,
    output wire        captured
);

  localparam [1:0] KIND_DROP = 2'd0;
  localparam [1:0] KIND_UNCORR = 2'd1;
  localparam [1:0] KIND_TREE = 2'd2;
  localparam SOURCES = 3 * PORTS + 2;
  localparam ONES_W = $clog2(SOURCES + 1);

  // ==========================================================================
  // Choice of the captured error
  // ==========================================================================

  wire dec_error = dec_valid && (dec_outcome != `KAY_RSN_ACCEPTED) &&
      (dec_outcome != `KAY_RSN_BUSY) && (dec_outcome != `KAY_RSN_DRAINING) &&
      (dec_outcome != `KAY_RSN_PARENT_NACK);

  wire [SOURCES-1:0] sources = {tree_valid, ecc_uncorr, dec_error, drop_valid};

  reg [ONES_W-1:0] error_count;
  integer source;
  always @(*) begin
    error_count = {ONES_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      error_count = error_count + {{(ONES_W - 1) {1'b0}}, sources[source]};
    end
  end

  // Lowest port's drop, then the decision, then the lowest ECC source
  reg [31:0] pick_info;
  reg [15:0] pick_chunk;
  integer port;
  always @(*) begin
    pick_info  = 32'd0;
    pick_chunk = 16'd0;
    if (tree_valid) begin
      pick_info  = {8'd0, tree_group, 8'd0, 2'b00, KIND_TREE, 4'd0};
      pick_chunk = tree_chunk;
    end
    // Banks in the low half of the ECC pulses come before egress ports
    for (port = PORTS - 1; port >= 0; port = port - 1) begin
      if (ecc_uncorr[PORTS+port]) begin
        pick_info  = {16'd0, 5'd0, port[`KAY_PORT_W-1:0], 2'b00, KIND_UNCORR, 4'd0};
        pick_chunk = 16'd0;
      end
    end
    for (port = PORTS - 1; port >= 0; port = port - 1) begin
      if (ecc_uncorr[port]) begin
        pick_info  = {16'd0, 5'd0, port[`KAY_PORT_W-1:0], 2'b00, KIND_UNCORR, 4'd0};
        pick_chunk = 16'd0;
      end
    end
    if (dec_error) begin
      pick_info = {
        {(8 - `KAY_RANK_W) {1'b0}},
        dec_rank,
        dec_group,
        5'd0,
        dec_port,
        2'b00,
        KIND_DROP,
        dec_outcome
      };
      pick_chunk = dec_chunk;
    end
    for (port = PORTS - 1; port >= 0; port = port - 1) begin
      if (drop_valid[port]) begin
        pick_info = {
          drop_rank[port*8+:8],
          drop_group[port*`KAY_GROUP_W+:`KAY_GROUP_W],
          5'd0,
          port[`KAY_PORT_W-1:0],
          2'b00,
          KIND_DROP,
          drop_reason[port*`KAY_REASON_W+:`KAY_REASON_W]
        };
        pick_chunk = drop_chunk[port*`KAY_CHUNK_W+:`KAY_CHUNK_W];
      end
    end
  end

  // ==========================================================================
  // Capture
  // ==========================================================================

  localparam MORE_BIT = 6;
  localparam VALID_BIT = 7;

  reg  [31:0] info_reg;
  reg  [15:0] chunk_reg;
  reg         captured_reg;

  wire        any_error = |sources;
  wire        several = (error_count > {{(ONES_W - 1) {1'b0}}, 1'b1});
  wire        held = info_reg[VALID_BIT] && !clear;
  wire        take = any_error && !held;

  always @(posedge clk) begin
    if (!rst_n) begin
      info_reg     <= 32'd0;
      chunk_reg    <= 16'd0;
      captured_reg <= 1'b0;
    end else begin
      captured_reg <= take;
      if (take) begin
        info_reg            <= pick_info;
        info_reg[MORE_BIT]  <= several;
        info_reg[VALID_BIT] <= 1'b1;
        chunk_reg           <= pick_chunk;
      end else if (clear) begin
        info_reg[MORE_BIT]  <= 1'b0;
        info_reg[VALID_BIT] <= 1'b0;
      end else if (any_error) begin
        info_reg[MORE_BIT] <= 1'b1;
      end
    end
  end

  assign err_info  = info_reg;
  assign err_chunk = chunk_reg;
  assign captured  = captured_reg;

endmodule

`default_nettype wire
