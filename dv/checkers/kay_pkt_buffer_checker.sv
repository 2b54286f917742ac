// ============================================================================
// kay_pkt_buffer_checker.sv
// Assertions for the packet buffer free list and side column
// ============================================================================

`include "kay_defs.vh"

module kay_pkt_buffer_checker #(
    parameter int LANES = 128
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            alloc_avail,
    input logic [     `KAY_PB_BLOCK_W-1:0] alloc_block,
    input logic                            alloc_en,
    input logic                            wr_en,
    input logic [     `KAY_PB_BLOCK_W-1:0] wr_block,
    input logic [      `KAY_PB_BEAT_W-1:0] wr_beat,
    input logic [             LANES/4-1:0] wr_side,
    input logic [      `KAY_PB_BLOCKS-1:0] free_mask_ingress,
    input logic [      `KAY_PB_BLOCKS-1:0] free_mask_lane,
    input logic                            rd_en,
    input logic [     `KAY_PB_BLOCK_W-1:0] rd_block,
    input logic [      `KAY_PB_BEAT_W-1:0] rd_beat,
    input logic [`KAY_PB_WAYS*LANES/4-1:0] rd_side,
    input logic [      `KAY_PB_BLOCKS-1:0] free_reg
);

  localparam int SIDE_W = LANES / 4;
  localparam int WAYS = `KAY_PB_WAYS;
  localparam int BEATS = `KAY_PB_BLOCKS * `KAY_PB_BLOCK_BEATS;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire [`KAY_PB_BLOCKS-1:0] freed = free_mask_ingress | free_mask_lane;

  // Allocation
  a_alloc_avail :
  assert property (alloc_en |-> alloc_avail)
  else $error("%m: allocation with no free block");

  a_alloc_free :
  assert property (alloc_en |-> free_reg[alloc_block])
  else $error("%m: block %0d allocated while in use", alloc_block);

  a_alloc_taken :
  assert property (rst_n && alloc_en |=> !free_reg[$past(alloc_block)])
  else $error("%m: allocated block still listed as free");

  // Release
  a_free_owned :
  assert property ((freed & free_reg) == '0)
  else $error("%m: free of a block that is already free, mask %b list %b", freed, free_reg);

  a_free_disjoint :
  assert property ((free_mask_ingress & free_mask_lane) == '0)
  else $error("%m: block freed by ingress and lane together");

  a_free_not_taken :
  assert property (alloc_en |-> !freed[alloc_block])
  else $error("%m: block %0d freed and allocated in one cycle", alloc_block);

  // Access to owned blocks only
  a_write_owned :
  assert property (wr_en |-> !free_reg[wr_block] || (alloc_en && (alloc_block == wr_block)))
  else $error("%m: write to free block %0d", wr_block);

  a_read_owned :
  assert property (rd_en |-> !free_reg[rd_block])
  else $error("%m: read of free block %0d", rd_block);

  // ==========================================================================
  // Side column
  // ==========================================================================
  // Each side word written since reset is read back with its beat

  logic [SIDE_W-1:0] side_shadow[BEATS];
  logic [BEATS-1:0] side_known;
  logic [WAYS*SIDE_W-1:0] side_expected;
  logic [WAYS*SIDE_W-1:0] side_checked;
  logic side_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_known <= '0;
      side_read  <= 1'b0;
    end else begin
      side_read <= rd_en;
      if (rd_en) begin
        for (int way = 0; way < WAYS; way++) begin
          int beat;
          beat = int'(rd_block) * `KAY_PB_BLOCK_BEATS + (int'(rd_beat) & ~(WAYS - 1)) + way;
          side_expected[way*SIDE_W+:SIDE_W] <= side_shadow[beat];
          side_checked[way*SIDE_W+:SIDE_W]  <= {SIDE_W{side_known[beat]}};
        end
      end
      if (wr_en) begin
        side_shadow[int'(wr_block)*`KAY_PB_BLOCK_BEATS+int'(wr_beat)] <= wr_side;
        side_known[int'(wr_block)*`KAY_PB_BLOCK_BEATS+int'(wr_beat)]  <= 1'b1;
      end
    end
  end

  a_side_read :
  assert property (side_read |-> ((rd_side ^ side_expected) & side_checked) == '0)
  else $error("%m: side words %h read back, %h written", rd_side, side_expected);

endmodule

bind kay_pkt_buffer kay_pkt_buffer_checker #(.LANES(LANES)) u_pkt_buffer_checker (.*);
