// ============================================================================
// kay_completion_finish.v
// Slot frees to the tracker and group events
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion_finish #(
    parameter SLOTS = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Group and chunk of each allocation
    input  wire                          wr_en,
    input  wire [     $clog2(SLOTS)-1:0] wr_index,
    input  wire [      `KAY_GROUP_W-1:0] wr_group,
    input  wire [      `KAY_CHUNK_W-1:0] wr_chunk,
    // Per-slot work
    input  wire [             SLOTS-1:0] event_want,
    input  wire [             SLOTS-1:0] event_completed,
    input  wire [             SLOTS-1:0] event_aborted,
    input  wire [             SLOTS-1:0] event_saturated,
    input  wire [             SLOTS-1:0] event_range,
    input  wire [             SLOTS-1:0] event_ecc,
    input  wire [             SLOTS-1:0] event_tree_error,
    input  wire [             SLOTS-1:0] free_want,
    input  wire [             SLOTS-1:0] free_done,
    input  wire [SLOTS*`KAY_ALLOC_W-1:0] slot_alloc,
    output wire [             SLOTS-1:0] event_taken,
    output wire [             SLOTS-1:0] free_taken,
    // Free request
    output wire                          free_valid,
    input  wire                          free_ready,
    output wire [       `KAY_SLOT_W-1:0] free_slot,
    output wire [      `KAY_ALLOC_W-1:0] free_alloc,
    output wire                          free_completed,
    // Group event
    output wire                          gev_valid,
    output wire [      `KAY_GROUP_W-1:0] gev_group,
    output wire [      `KAY_CHUNK_W-1:0] gev_chunk,
    output wire                          gev_completed,
    output wire                          gev_aborted,
    output wire                          gev_saturated,
    output wire                          gev_range,
    output wire                          gev_ecc,
    output wire                          gev_tree_error
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  integer k;

  // ==========================================================================
  // Pick
  // ==========================================================================
  // A slot's event leaves with its free or before it, so the group and chunk
  // are read before the tracker can allocate the slot again. A free waits
  // while the free register is full, and its event may then leave alone.

  reg free_valid_reg;

  wire free_room = !free_valid_reg;
  wire [SLOTS-1:0] request = event_want | (free_want & {SLOTS{free_room}});
  wire [SLOTS-1:0] grant;
  wire pick = |request;

  kay_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(pick),
      .grant  (grant)
  );

  reg [ SLOT_W-1:0] pick_slot;
  reg [ALLOC_W-1:0] pick_alloc;

  always @* begin
    pick_slot  = {SLOT_W{1'b0}};
    pick_alloc = {ALLOC_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      pick_slot  = pick_slot | ({SLOT_W{grant[k]}} & k[SLOT_W-1:0]);
      pick_alloc = pick_alloc | ({ALLOC_W{grant[k]}} & slot_alloc[k*ALLOC_W+:ALLOC_W]);
    end
  end

  wire pick_event = |(grant & event_want);
  wire pick_free = |(grant & free_want) && free_room;

  assign event_taken = grant & event_want;
  assign free_taken  = grant & free_want & {SLOTS{free_room}};

  // ==========================================================================
  // Free register
  // ==========================================================================

  reg [ SLOT_W-1:0] free_slot_reg;
  reg [ALLOC_W-1:0] free_alloc_reg;
  reg               free_completed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
    end else if (pick_free) begin
      free_valid_reg <= 1'b1;
    end else if (free_ready) begin
      free_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pick_free) begin
      free_slot_reg      <= pick_slot;
      free_alloc_reg     <= pick_alloc;
      free_completed_reg <= |(grant & free_done);
    end
  end

  assign free_valid     = free_valid_reg;
  assign free_slot      = free_slot_reg;
  assign free_alloc     = free_alloc_reg;
  assign free_completed = free_completed_reg;

  // ==========================================================================
  // Group events
  // ==========================================================================

  wire [GROUP_W+CHUNK_W-1:0] name_word;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(GROUP_W + CHUNK_W)
  ) u_name_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_index),
      .wr_data({wr_group, wr_chunk}),
      .rd_en  (pick_event),
      .rd_addr(pick_slot[ADDR_W-1:0]),
      .rd_data(name_word)
  );

  reg       gev_valid_reg;
  reg [5:0] gev_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gev_valid_reg <= 1'b0;
    end else begin
      gev_valid_reg <= pick_event;
    end
  end

  always @(posedge clk) begin
    if (pick_event) begin
      gev_flags_reg <= {
        |(grant & event_completed),
        |(grant & event_aborted),
        |(grant & event_saturated),
        |(grant & event_range),
        |(grant & event_ecc),
        |(grant & event_tree_error)
      };
    end
  end

  assign gev_valid      = gev_valid_reg;
  assign gev_group      = name_word[CHUNK_W+:GROUP_W];
  assign gev_chunk      = name_word[CHUNK_W-1:0];
  assign gev_completed  = gev_flags_reg[5];
  assign gev_aborted    = gev_flags_reg[4];
  assign gev_saturated  = gev_flags_reg[3];
  assign gev_range      = gev_flags_reg[2];
  assign gev_ecc        = gev_flags_reg[1];
  assign gev_tree_error = gev_flags_reg[0];

endmodule

`default_nettype wire
