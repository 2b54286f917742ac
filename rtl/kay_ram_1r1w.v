// ============================================================================
// kay_ram_1r1w.v
// One-read one-write RAM wrapper, registered read
// ============================================================================

`default_nettype none

module kay_ram_1r1w #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // --------------------------------------------------------------------------
  // Macro selection
  // --------------------------------------------------------------------------
  // Arrays above FLOP_BITS are tiled from the ASAP7 1R1W register files when
  // KAY_RAM_MACROS is defined (synthesis and layout). Every other build keeps
  // the behavioural array, whose timing at the ports is the same.
`ifdef KAY_RAM_MACROS
  localparam FLOP_BITS = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  // Tile shape: 32x46 up to 32 words, else banks of 64x64. The 128x64 file
  // is not used, because the router cannot reach its pins without end-of-line
  // faults against its own M4 straps.
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;

  generate
    if (USE_MACRO == 0) begin : g_flops

      // ----------------------------------------------------------------------
      // Behavioural array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // A read of the word written in the same cycle returns the old word
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macro

      // ----------------------------------------------------------------------
      // Address split
      // ----------------------------------------------------------------------
      wire [MACRO_ADDR_W-1:0] wr_row;
      wire [MACRO_ADDR_W-1:0] rd_row;
      wire [      BANK_W-1:0] wr_bank;
      wire [      BANK_W-1:0] rd_bank;

      if (ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign wr_row  = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_row  = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_bank = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_bank = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single
        assign wr_row  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_row  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_bank = {BANK_W{1'b0}};
        assign rd_bank = {BANK_W{1'b0}};
      end

      // ----------------------------------------------------------------------
      // Tiles
      // ----------------------------------------------------------------------
      // Spare columns of the last tile are written with zero and never read.
      wire [      PADDED_W-1:0] wr_data_padded;
      wire [      PADDED_W-1:0] tile_mask;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BANKS*PADDED_W-1:0] bank_data;
      /* verilator lint_on UNUSEDSIGNAL */

      assign tile_mask = {PADDED_W{1'b1}};

      if (PADDED_W > WIDTH) begin : g_pad
        assign wr_data_padded = {{(PADDED_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_padded = wr_data;
      end

      genvar bank;
      genvar column;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_wr_en;
        wire bank_rd_en;

        assign bank_wr_en = wr_en && (wr_bank == bank);
        assign bank_rd_en = rd_en && (rd_bank == bank);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LOW = column * MACRO_WIDTH;
          localparam OUT_LOW = bank * PADDED_W + LOW;

          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (rd_row),
                .rdata_out(bank_data[OUT_LOW+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (wr_row),
                .wdata_in (wr_data_padded[LOW+:MACRO_WIDTH]),
                .wmask_in (tile_mask[LOW+:MACRO_WIDTH])
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (rd_row),
                .rdata_out(bank_data[OUT_LOW+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (wr_row),
                .wdata_in (wr_data_padded[LOW+:MACRO_WIDTH]),
                .wmask_in (tile_mask[LOW+:MACRO_WIDTH])
            );
          end
        end
      end

      // ----------------------------------------------------------------------
      // Read bank select
      // ----------------------------------------------------------------------
      // The select follows rd_en like the tiles' own output registers, so
      // rd_data holds between reads as the behavioural array does.
      if (BANKS > 1) begin : g_select
        reg [BANK_W-1:0] rd_bank_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_bank_reg <= rd_bank;
          end
        end

        assign rd_data = bank_data[rd_bank_reg*PADDED_W+:WIDTH];
      end else begin : g_direct
        assign rd_data = bank_data[WIDTH-1:0];
      end

    end
  endgenerate

endmodule

`default_nettype wire
