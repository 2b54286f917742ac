// ============================================================================
// kay_pkt_buffer.v
// Per-port packet store, four-way beat interleave
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_pkt_buffer #(
    parameter LANES = 128
) (
    input  wire                            clk,
    input  wire                            rst_n,
    output wire                            alloc_avail,
    output wire [     `KAY_PB_BLOCK_W-1:0] alloc_block,
    input  wire                            alloc_en,
    input  wire                            wr_en,
    input  wire [     `KAY_PB_BLOCK_W-1:0] wr_block,
    input  wire [      `KAY_PB_BEAT_W-1:0] wr_beat,
    input  wire [             LANES*8-1:0] wr_data,
    input  wire [             LANES/4-1:0] wr_side,
    input  wire [      `KAY_PB_BLOCKS-1:0] free_mask_ingress,
    input  wire [      `KAY_PB_BLOCKS-1:0] free_mask_lane,
    input  wire                            rd_en,
    input  wire [     `KAY_PB_BLOCK_W-1:0] rd_block,
    // A read returns the whole aligned group, so the way bits of rd_beat are
    // not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `KAY_PB_BEAT_W-1:0] rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`KAY_PB_WAYS*LANES*8-1:0] rd_data,
    output wire [`KAY_PB_WAYS*LANES/4-1:0] rd_side
);

  localparam DATA_W = LANES * 8;
  localparam SIDE_W = LANES / 4;
  localparam ENTRY_W = DATA_W + SIDE_W;
  localparam BLOCKS = `KAY_PB_BLOCKS;
  localparam WAYS = `KAY_PB_WAYS;
  localparam WAY_W = 2;
  localparam GROUP_W = `KAY_PB_BEAT_W - WAY_W;
  localparam WORDS = BLOCKS * `KAY_PB_BLOCK_BEATS / WAYS;
  localparam WORD_W = `KAY_PB_BLOCK_W + GROUP_W;

  // ==========================================================================
  // Free list
  // ==========================================================================

  reg     [         BLOCKS-1:0] free_reg;
  reg     [`KAY_PB_BLOCK_W-1:0] first_free;
  reg     [         BLOCKS-1:0] take;
  integer                       block;

  // Lowest free block
  always @(*) begin
    first_free = {`KAY_PB_BLOCK_W{1'b0}};
    for (block = BLOCKS - 1; block >= 0; block = block - 1) begin
      if (free_reg[block]) begin
        first_free = block[`KAY_PB_BLOCK_W-1:0];
      end
    end
  end

  always @(*) begin
    take = {BLOCKS{1'b0}};
    take[first_free] = alloc_en;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {BLOCKS{1'b1}};
    end else begin
      free_reg <= (free_reg & ~take) | free_mask_ingress | free_mask_lane;
    end
  end

  assign alloc_avail = |free_reg;
  assign alloc_block = first_free;

  // ==========================================================================
  // Beat arrays
  // ==========================================================================
  // Beat i of block b is in array i mod 4 at word 4b + i div 4, so that an
  // aligned group of four beats is read in one cycle. The side word of a beat
  // sits above its data in the same word, where it takes spare bits of the
  // register-file tiles instead of arrays of its own.

  wire [ WAY_W-1:0] wr_way = wr_beat[WAY_W-1:0];
  wire [WORD_W-1:0] wr_word = {wr_block, wr_beat[`KAY_PB_BEAT_W-1:WAY_W]};
  wire [WORD_W-1:0] rd_word = {rd_block, rd_beat[`KAY_PB_BEAT_W-1:WAY_W]};

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [ENTRY_W-1:0] way_entry;

      kay_ram_1r1w #(
          .DEPTH(WORDS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en && (wr_way == way)),
          .wr_addr(wr_word),
          .wr_data({wr_side, wr_data}),
          .rd_en  (rd_en),
          .rd_addr(rd_word),
          .rd_data(way_entry)
      );

      assign rd_data[way*DATA_W+:DATA_W] = way_entry[DATA_W-1:0];
      assign rd_side[way*SIDE_W+:SIDE_W] = way_entry[DATA_W+:SIDE_W];
    end
  endgenerate

endmodule

`default_nettype wire
