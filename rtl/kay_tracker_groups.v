// ============================================================================
// kay_tracker_groups.v
// Tracker group state memory with commit bypass
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_tracker_groups #(
    parameter PORTS = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Read issue
    input  wire                                 s1_valid,
    input  wire [             `KAY_GROUP_W-1:0] s1_group,
    // Read stage
    input  wire [             `KAY_GROUP_W-1:0] s2_group,
    input  wire [             `KAY_CHUNK_W-1:0] s2_chunk,
    // Group written by the previous decision
    input  wire                                 last_group_write,
    input  wire [             `KAY_GROUP_W-1:0] last_group_index,
    input  wire [               `KAY_GEN_W-1:0] last_group_generation,
    input  wire [             `KAY_CHUNK_W-1:0] last_group_base,
    input  wire [              `KAY_WINDOW-1:0] last_group_done,
    input  wire [           `KAY_MEMBERS_W-1:0] last_group_slots,
    // Decision stage view
    output wire [                          1:0] s3_status,
    output wire [               `KAY_GEN_W-1:0] s3_generation,
    output wire [             `KAY_CHUNK_W-1:0] s3_base,
    output wire [              `KAY_WINDOW-1:0] s3_done,
    output wire [           `KAY_MEMBERS_W-1:0] s3_slots,
    output wire [             `KAY_CHUNK_W-1:0] s3_offset,
    // Commit
    input  wire                                 wr_en,
    input  wire [             `KAY_GROUP_W-1:0] wr_group,
    input  wire [                          1:0] wr_status,
    input  wire [               `KAY_GEN_W-1:0] wr_generation,
    input  wire [             `KAY_CHUNK_W-1:0] wr_base,
    input  wire [              `KAY_WINDOW-1:0] wr_done,
    input  wire [           `KAY_MEMBERS_W-1:0] wr_slots,
    // Port bits of the second tree, written with every commit
    input  wire                                 bits_wr_en,
    input  wire [PORTS*(1+`KAY_LINK_GEN_W)-1:0] bits_wr_data,
    output wire [PORTS*(1+`KAY_LINK_GEN_W)-1:0] s2_bits
);

  localparam GROUPS = `KAY_GROUPS;
  localparam GEN_W = `KAY_GEN_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam WINDOW = `KAY_WINDOW;
  localparam SLOTS_W = `KAY_MEMBERS_W;
  localparam STATUS_W = 2;
  localparam BITS_W = PORTS * (1 + `KAY_LINK_GEN_W);

  // Memory word fields
  localparam SLOTS_LSB = 0;
  localparam DONE_LSB = SLOTS_LSB + SLOTS_W;
  localparam BASE_LSB = DONE_LSB + WINDOW;
  localparam GEN_LSB = BASE_LSB + CHUNK_W;
  localparam BITS_LSB = GEN_LSB + GEN_W;
  localparam WORD_W = BITS_LSB + BITS_W;

  integer k;

  // ==========================================================================
  // Status flops
  // ==========================================================================

  reg [STATUS_W-1:0] status_reg[0:GROUPS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < GROUPS; k = k + 1) begin
        status_reg[k] <= `KAY_GSTAT_FREE;
      end
    end else if (wr_en) begin
      status_reg[wr_group] <= wr_status;
    end
  end

  // ==========================================================================
  // Generation, window, slot count and port bit memory
  // ==========================================================================
  // The word of a free group is never used, so the memory needs no clear.
  // The port bits take the spare columns of the memory's tiles. A commit
  // of either part writes the whole word, the other part as the decision
  // stage sees it, so neither needs the other's bypass.

  wire [WORD_W-1:0] rd_word;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(WORD_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (wr_en || bits_wr_en),
      .wr_addr(wr_group),
      .wr_data({bits_wr_data, wr_generation, wr_base, wr_done, wr_slots}),
      .rd_en  (s1_valid),
      .rd_addr(s1_group),
      .rd_data(rd_word)
  );

  // ==========================================================================
  // Stage 2: bypass the write that the read missed
  // ==========================================================================

  wire take_last = last_group_write && (last_group_index == s2_group);

  wire [GEN_W-1:0] generation = take_last ? last_group_generation : rd_word[GEN_LSB+:GEN_W];
  wire [CHUNK_W-1:0] base = take_last ? last_group_base : rd_word[BASE_LSB+:CHUNK_W];
  wire [WINDOW-1:0] done = take_last ? last_group_done : rd_word[DONE_LSB+:WINDOW];
  wire [SLOTS_W-1:0] slots = take_last ? last_group_slots : rd_word[SLOTS_LSB+:SLOTS_W];

  assign s2_bits = rd_word[BITS_LSB+:BITS_W];

  reg [STATUS_W-1:0] s3_status_reg;
  reg [GEN_W-1:0] s3_generation_reg;
  reg [CHUNK_W-1:0] s3_base_reg;
  reg [WINDOW-1:0] s3_done_reg;
  reg [SLOTS_W-1:0] s3_slots_reg;
  reg [CHUNK_W-1:0] s3_offset_reg;

  always @(posedge clk) begin
    s3_status_reg     <= status_reg[s2_group];
    s3_generation_reg <= generation;
    s3_base_reg       <= base;
    s3_done_reg       <= done;
    s3_slots_reg      <= slots;
    s3_offset_reg     <= s2_chunk - base;
  end

  assign s3_status     = s3_status_reg;
  assign s3_generation = s3_generation_reg;
  assign s3_base       = s3_base_reg;
  assign s3_done       = s3_done_reg;
  assign s3_slots      = s3_slots_reg;
  assign s3_offset     = s3_offset_reg;

endmodule

`default_nettype wire
