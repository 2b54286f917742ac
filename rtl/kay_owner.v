// ============================================================================
// kay_owner.v
// Chunk owner, chunk number modulo member count
// ============================================================================
`default_nettype none
`include "kay_defs.vh"

module kay_owner #(
    parameter MAX_MEMBERS = 64,
    parameter TAG_W       = 2
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start_valid,
    input  wire [  `KAY_CHUNK_W-1:0] start_chunk,
    input  wire [`KAY_MEMBERS_W-1:0] start_count,
    input  wire [         TAG_W-1:0] start_tag,
    output wire                      owner_valid,
    output wire [   `KAY_RANK_W-1:0] owner_rank,
    output wire [         TAG_W-1:0] owner_tag
);

  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam COUNT_W = `KAY_MEMBERS_W;
  localparam RANK_W = `KAY_RANK_W;
  localparam HALF_W = CHUNK_W / 2;
  localparam SUM_W = HALF_W + COUNT_W;
  localparam TABLE_SIZE = 1 << COUNT_W;
  localparam [31:0] CHUNK_MAX = (1 << CHUNK_W) - 1;

  // ==========================================================================
  // Reciprocal table
  // ==========================================================================
  // Entry n holds floor((2^16 - 1) / n), so floor(c x entry / 2^16) is the
  // quotient or one less for every 16-bit c, and the remainder left by that
  // estimate is below 2n. Counts of zero and above MAX_MEMBERS read zero.

  wire [TABLE_SIZE*CHUNK_W-1:0] reciprocals;

  genvar count;
  generate
    for (count = 0; count < TABLE_SIZE; count = count + 1) begin : g_table
      if ((count == 0) || (count > MAX_MEMBERS)) begin : g_unused
        assign reciprocals[count*CHUNK_W+:CHUNK_W] = {CHUNK_W{1'b0}};
      end else begin : g_used
        localparam [31:0] RECIPROCAL_VALUE = CHUNK_MAX / count;
        assign reciprocals[count*CHUNK_W+:CHUNK_W] = RECIPROCAL_VALUE[CHUNK_W-1:0];
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 1: reciprocal
  // ==========================================================================
  // The table read takes about 0.9 ns, so it is made ahead of the first
  // register rather than ahead of the multiply.

  wire [CHUNK_W-1:0] reciprocal = reciprocals[start_count*CHUNK_W+:CHUNK_W];

  reg input_valid_reg;
  reg [CHUNK_W-1:0] input_chunk_reg;
  reg [CHUNK_W-1:0] reciprocal_reg;
  reg [COUNT_W-1:0] input_count_reg;
  reg [TAG_W-1:0] input_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      input_valid_reg <= 1'b0;
    end else begin
      input_valid_reg <= start_valid;
    end
  end

  always @(posedge clk) begin
    input_chunk_reg <= start_chunk;
    reciprocal_reg  <= reciprocal;
    input_count_reg <= start_count;
    input_tag_reg   <= start_tag;
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================
  // One 16 x 16 multiply does not fit the period, so the product is made as
  // two halves, one for each byte of the reciprocal, and added in the next
  // stage. The low byte of the low half never carries into the quotient, and
  // no bit above the low COUNT_W bits of the quotient is kept.

  // Partial products
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W+HALF_W-1:0] product_low = input_chunk_reg * reciprocal_reg[HALF_W-1:0];
  wire [CHUNK_W-1:0] product_high = input_chunk_reg * reciprocal_reg[CHUNK_W-1:HALF_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg quotient_valid_reg;
  reg [SUM_W-1:0] product_low_reg;
  reg [SUM_W-1:0] product_high_reg;
  reg [COUNT_W-1:0] chunk_low_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [TAG_W-1:0] quotient_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quotient_valid_reg <= 1'b0;
    end else begin
      quotient_valid_reg <= input_valid_reg;
    end
  end

  always @(posedge clk) begin
    product_low_reg  <= product_low[SUM_W+HALF_W-1:HALF_W];
    product_high_reg <= product_high[SUM_W-1:0];
    chunk_low_reg    <= input_chunk_reg[COUNT_W-1:0];
    count_reg        <= input_count_reg;
    quotient_tag_reg <= input_tag_reg;
  end

  // ==========================================================================
  // Stage 3: quotient, multiply back and correct
  // ==========================================================================
  // Only the low COUNT_W bits of the quotient are formed. The remainder
  // before correction is below 2 x 64, so it is exact in COUNT_W bits.

  // The sum is the estimate in units of 2^8
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] estimate = product_high_reg + product_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COUNT_W-1:0] quotient = estimate[HALF_W+:COUNT_W];
  wire [COUNT_W-1:0] multiple = quotient * count_reg;
  wire [COUNT_W-1:0] partial = chunk_low_reg - multiple;
  wire partial_over = (partial >= count_reg);

  // The remainder is below the count, which is at most 64
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] remainder = partial_over ? partial - count_reg : partial;
  /* verilator lint_on UNUSEDSIGNAL */

  reg owner_valid_reg;
  reg [RANK_W-1:0] owner_rank_reg;
  reg [TAG_W-1:0] owner_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_reg <= 1'b0;
    end else begin
      owner_valid_reg <= quotient_valid_reg;
    end
  end

  always @(posedge clk) begin
    owner_rank_reg <= remainder[RANK_W-1:0];
    owner_tag_reg  <= quotient_tag_reg;
  end

  assign owner_valid = owner_valid_reg;
  assign owner_rank  = owner_rank_reg;
  assign owner_tag   = owner_tag_reg;

endmodule

`default_nettype wire
