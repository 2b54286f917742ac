// ============================================================================
// kay_tracker_slots.v
// Tracker slot records, CAM search and record read
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_tracker_slots #(
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // Key of a slot named by an internal request
    input  wire [ `KAY_SLOT_W-1:0] lookup_slot,
    output wire [`KAY_GROUP_W-1:0] lookup_group,
    output wire [`KAY_CHUNK_W-1:0] lookup_chunk,
    // Key of the slot named by a waiting abort request
    input  wire [ `KAY_SLOT_W-1:0] abort_slot,
    output wire [`KAY_GROUP_W-1:0] abort_group,
    output wire [`KAY_CHUNK_W-1:0] abort_chunk,
    // Search stage
    input  wire                    s1_valid,
    input  wire                    s1_is_desc,
    input  wire [`KAY_GROUP_W-1:0] s1_group,
    input  wire [`KAY_CHUNK_W-1:0] s1_chunk,
    input  wire [ `KAY_SLOT_W-1:0] s1_slot,
    // Phase reported by completion
    input  wire                    phase_valid,
    input  wire [ `KAY_SLOT_W-1:0] phase_slot,
    input  wire [`KAY_ALLOC_W-1:0] phase_alloc,
    input  wire [             1:0] phase_state,
    // Read stage
    input  wire                    s2_is_desc,
    input  wire [`KAY_GROUP_W-1:0] s2_group,
    input  wire [`KAY_CHUNK_W-1:0] s2_chunk,
    // Slot written by the previous decision
    input  wire                    last_slot_write,
    input  wire [ `KAY_SLOT_W-1:0] last_slot_index,
    input  wire                    last_slot_cam_valid,
    input  wire [`KAY_GROUP_W-1:0] last_slot_group,
    input  wire [`KAY_CHUNK_W-1:0] last_slot_chunk,
    // Decision stage view
    output wire                    s3_hit,
    output wire [ `KAY_SLOT_W-1:0] s3_hit_slot,
    output wire                    s3_in_use,
    output wire [             2:0] s3_state,
    output wire [`KAY_ALLOC_W-1:0] s3_alloc,
    output wire [`KAY_COUNT_W-1:0] s3_count,
    output wire [ MAX_MEMBERS-1:0] s3_bitmap,
    output wire                    s3_first_valid,
    output wire [ `KAY_SLOT_W-1:0] s3_first_slot,
    output wire [`KAY_ALLOC_W-1:0] s3_first_alloc,
    output wire                    s3_second_valid,
    output wire [ `KAY_SLOT_W-1:0] s3_second_slot,
    output wire [`KAY_ALLOC_W-1:0] s3_second_alloc,
    output wire                    s3_pair,
    output wire                    s3_half_first_valid,
    output wire [ `KAY_SLOT_W-1:0] s3_half_first_slot,
    output wire [`KAY_ALLOC_W-1:0] s3_half_first_alloc,
    output wire                    s3_half_second_valid,
    output wire [ `KAY_SLOT_W-1:0] s3_half_second_slot,
    output wire [`KAY_ALLOC_W-1:0] s3_half_second_alloc,
    output wire                    s3_pair_first_valid,
    output wire [ `KAY_SLOT_W-1:0] s3_pair_first_slot,
    output wire [`KAY_ALLOC_W-1:0] s3_pair_first_alloc,
    output wire                    s3_pair_second_valid,
    output wire [ `KAY_SLOT_W-1:0] s3_pair_second_slot,
    output wire [`KAY_ALLOC_W-1:0] s3_pair_second_alloc,
    // Partner of the slot written by the previous decision, after that write
    output wire                    last_partner_in_use,
    output wire [`KAY_ALLOC_W-1:0] last_partner_alloc,
    // Commit
    input  wire                    wr_en,
    input  wire [ `KAY_SLOT_W-1:0] wr_slot,
    input  wire                    wr_pair,
    input  wire                    wr_cam_valid,
    input  wire                    wr_in_use,
    input  wire [             2:0] wr_state,
    input  wire [`KAY_ALLOC_W-1:0] wr_alloc,
    input  wire [`KAY_GROUP_W-1:0] wr_group,
    input  wire [`KAY_CHUNK_W-1:0] wr_chunk,
    input  wire [`KAY_COUNT_W-1:0] wr_count,
    input  wire [ MAX_MEMBERS-1:0] wr_bitmap
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam COUNT_W = `KAY_COUNT_W;
  localparam STATE_W = 3;

  // Odd slots, which an exact chunk on its even partner reserves
  localparam [SLOTS-1:0] ODD_SLOTS = {(SLOTS / 2) {2'b10}};

  // Slot states
  localparam [STATE_W-1:0] SLOT_ACCEPTING = 3'd0;
  localparam [STATE_W-1:0] SLOT_ABORTING = 3'd2;
  localparam [STATE_W-1:0] SLOT_WAITING = 3'd3;
  localparam [STATE_W-1:0] SLOT_RETAINED = 3'd5;

  integer                   k;

  // ==========================================================================
  // Slot records
  // ==========================================================================

  reg     [      SLOTS-1:0] cam_valid_reg;
  reg     [      SLOTS-1:0] in_use_reg;
  reg     [      SLOTS-1:0] pair_reg;
  reg     [    STATE_W-1:0] state_reg         [0:SLOTS-1];
  reg     [    ALLOC_W-1:0] alloc_reg         [0:SLOTS-1];
  reg     [    GROUP_W-1:0] group_reg         [0:SLOTS-1];
  reg     [    CHUNK_W-1:0] chunk_reg         [0:SLOTS-1];
  reg     [    COUNT_W-1:0] count_reg         [0:SLOTS-1];
  reg     [MAX_MEMBERS-1:0] bitmap_reg        [0:SLOTS-1];

  wire    [      SLOTS-1:0] wr_select;
  wire    [      SLOTS-1:0] s1_slot_select;
  wire    [      SLOTS-1:0] lookup_select;
  wire    [      SLOTS-1:0] abort_select;
  wire    [      SLOTS-1:0] last_write_select;
  wire    [      SLOTS-1:0] phase_select;

  reg                       phase_valid_reg;
  reg     [     SLOT_W-1:0] phase_slot_reg;
  reg     [    ALLOC_W-1:0] phase_alloc_reg;
  reg     [    STATE_W-1:0] phase_state_reg;
  wire                      phase_apply;

  // Partner of the slot written now, and of the slot written last
  wire    [      SLOTS-1:0] partner_of_write;
  wire    [      SLOTS-1:0] partner_of_last;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_decode
      localparam [SLOT_W-1:0] INDEX = g;
      localparam [SLOT_W-1:0] PARTNER = g ^ 1;
      assign wr_select[g]         = wr_en && (wr_slot == INDEX);
      assign partner_of_write[g]  = wr_en && wr_pair && (wr_slot == PARTNER);
      assign partner_of_last[g]   = (last_slot_index == PARTNER);
      assign s1_slot_select[g]    = (s1_slot == INDEX);
      assign lookup_select[g]     = (lookup_slot == INDEX);
      assign abort_select[g]      = (abort_slot == INDEX);
      assign last_write_select[g] = last_slot_write && (last_slot_index == INDEX);
      assign phase_select[g]      = (phase_slot_reg == INDEX);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      cam_valid_reg <= {SLOTS{1'b0}};
      in_use_reg    <= {SLOTS{1'b0}};
      pair_reg      <= {SLOTS{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        state_reg[k] <= {STATE_W{1'b0}};
        alloc_reg[k] <= {ALLOC_W{1'b0}};
      end
    end else begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (wr_select[k]) begin
          cam_valid_reg[k] <= wr_cam_valid;
          in_use_reg[k]    <= wr_in_use;
          pair_reg[k]      <= wr_pair;
          state_reg[k]     <= wr_state;
          alloc_reg[k]     <= wr_alloc;
        end else if (partner_of_write[k]) begin
          // Odd slot of a pair, reserved while its partner holds the chunk
          cam_valid_reg[k] <= 1'b0;
          in_use_reg[k]    <= wr_in_use;
          pair_reg[k]      <= wr_in_use;
        end else if (phase_apply && phase_select[k]) begin
          state_reg[k] <= phase_state_reg;
        end
      end
    end
  end

  // ==========================================================================
  // Phase events
  // ==========================================================================
  // A phase event is registered and written in the next cycle, after the
  // check of its allocation number. A decision that commits the same slot in
  // that cycle wins, which only an abort or a free can do. The record read
  // of that cycle takes the new phase, so the next decision sees it.

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_valid_reg <= 1'b0;
    end else begin
      phase_valid_reg <= phase_valid;
    end
  end

  always @(posedge clk) begin
    phase_slot_reg  <= phase_slot;
    phase_alloc_reg <= phase_alloc;
    phase_state_reg <= (phase_state == `KAY_PHASE_RETAINED) ? SLOT_RETAINED : SLOT_WAITING;
  end

  // A reserved odd slot takes no phase of its own
  wire [SLOTS-1:0] reserved = pair_reg & ODD_SLOTS;

  reg phase_in_use;
  reg [ALLOC_W-1:0] phase_current_alloc;
  reg [STATE_W-1:0] phase_current_state;

  always @* begin
    phase_in_use        = 1'b0;
    phase_current_alloc = {ALLOC_W{1'b0}};
    phase_current_state = {STATE_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      phase_in_use        = phase_in_use | (phase_select[k] & in_use_reg[k] & ~reserved[k]);
      phase_current_alloc = phase_current_alloc | ({ALLOC_W{phase_select[k]}} & alloc_reg[k]);
      phase_current_state = phase_current_state | ({STATE_W{phase_select[k]}} & state_reg[k]);
    end
  end

  // Stale events and events for an aborted or still accepting slot are dropped
  assign phase_apply = phase_valid_reg && phase_in_use && (phase_current_alloc == phase_alloc_reg) &&
                       (phase_current_state != SLOT_ACCEPTING) &&
                       (phase_current_state != SLOT_ABORTING);

  // Key, count and bitmap are only read while the slot is in use
  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (wr_select[k]) begin
        group_reg[k]  <= wr_group;
        chunk_reg[k]  <= wr_chunk;
        count_reg[k]  <= wr_count;
        bitmap_reg[k] <= wr_bitmap;
      end
    end
  end

  // ==========================================================================
  // Key lookup for internal requests
  // ==========================================================================

  reg [GROUP_W-1:0] lookup_group_mux;
  reg [CHUNK_W-1:0] lookup_chunk_mux;
  reg [GROUP_W-1:0] abort_group_mux;
  reg [CHUNK_W-1:0] abort_chunk_mux;

  always @* begin
    lookup_group_mux = {GROUP_W{1'b0}};
    lookup_chunk_mux = {CHUNK_W{1'b0}};
    abort_group_mux  = {GROUP_W{1'b0}};
    abort_chunk_mux  = {CHUNK_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      lookup_group_mux = lookup_group_mux | ({GROUP_W{lookup_select[k]}} & group_reg[k]);
      lookup_chunk_mux = lookup_chunk_mux | ({CHUNK_W{lookup_select[k]}} & chunk_reg[k]);
      abort_group_mux  = abort_group_mux | ({GROUP_W{abort_select[k]}} & group_reg[k]);
      abort_chunk_mux  = abort_chunk_mux | ({CHUNK_W{abort_select[k]}} & chunk_reg[k]);
    end
  end

  assign lookup_group = lookup_group_mux;
  assign lookup_chunk = lookup_chunk_mux;
  assign abort_group  = abort_group_mux;
  assign abort_chunk  = abort_chunk_mux;

  // ==========================================================================
  // Stage 1: CAM search
  // ==========================================================================
  // An internal request carries its slot, so its one-hot slot takes the place
  // of the search result.

  reg [SLOTS-1:0] search_match;
  reg [SLOTS-1:0] s2_select_reg;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      search_match[k] = cam_valid_reg[k] && (group_reg[k] == s1_group) &&
                        (chunk_reg[k] == s1_chunk);
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_select_reg <= s1_is_desc ? search_match : s1_slot_select;
    end
  end

  // ==========================================================================
  // Stage 2: correct the search and read the record
  // ==========================================================================

  // The previous decision's slot write landed after the search
  wire last_key_match = last_slot_cam_valid && (last_slot_group == s2_group) &&
                        (last_slot_chunk == s2_chunk);
  wire [SLOTS-1:0] hit_vector = (s2_select_reg & ~last_write_select) |
                                (last_write_select & {SLOTS{last_key_match}});
  wire [SLOTS-1:0] read_select = s2_is_desc ? hit_vector : s2_select_reg;

  wire phase_on_read = phase_apply && (|(read_select & phase_select));

  reg [SLOT_W-1:0] read_index;
  reg read_in_use;
  reg [STATE_W-1:0] read_state;
  reg [ALLOC_W-1:0] read_alloc;
  reg [COUNT_W-1:0] read_count;
  reg [MAX_MEMBERS-1:0] read_bitmap;
  reg read_pair;

  always @* begin
    read_index  = {SLOT_W{1'b0}};
    read_in_use = 1'b0;
    read_state  = {STATE_W{1'b0}};
    read_alloc  = {ALLOC_W{1'b0}};
    read_count  = {COUNT_W{1'b0}};
    read_bitmap = {MAX_MEMBERS{1'b0}};
    read_pair   = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      read_index  = read_index | ({SLOT_W{hit_vector[k]}} & k[SLOT_W-1:0]);
      read_in_use = read_in_use | (read_select[k] & in_use_reg[k]);
      read_state  = read_state | ({STATE_W{read_select[k]}} & state_reg[k]);
      read_alloc  = read_alloc | ({ALLOC_W{read_select[k]}} & alloc_reg[k]);
      read_count  = read_count | ({COUNT_W{read_select[k]}} & count_reg[k]);
      read_bitmap = read_bitmap | ({MAX_MEMBERS{read_select[k]}} & bitmap_reg[k]);
      read_pair   = read_pair | (read_select[k] & pair_reg[k]);
    end
  end

  // Lowest and highest free slots, so that one allocation in the next stage
  // still leaves a candidate
  wire [SLOTS-1:0] free_vector = ~in_use_reg;
  wire [SLOTS-1:0] first_free_select = free_vector & (~free_vector + {{(SLOTS - 1) {1'b0}}, 1'b1});
  reg  [SLOTS-1:0] free_reversed;
  reg  [SLOTS-1:0] last_free_select;
  wire [SLOTS-1:0] last_reversed = free_reversed & (~free_reversed + {{(SLOTS - 1) {1'b0}}, 1'b1});

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      free_reversed[k] = free_vector[SLOTS-1-k];
      last_free_select[k] = last_reversed[SLOTS-1-k];
    end
  end

  reg [ SLOT_W-1:0] first_free;
  reg [ SLOT_W-1:0] last_free;
  reg [ALLOC_W-1:0] first_free_alloc;
  reg [ALLOC_W-1:0] last_free_alloc;

  always @* begin
    first_free       = {SLOT_W{1'b0}};
    last_free        = {SLOT_W{1'b0}};
    first_free_alloc = {ALLOC_W{1'b0}};
    last_free_alloc  = {ALLOC_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      first_free       = first_free | ({SLOT_W{first_free_select[k]}} & k[SLOT_W-1:0]);
      last_free        = last_free | ({SLOT_W{last_free_select[k]}} & k[SLOT_W-1:0]);
      first_free_alloc = first_free_alloc | ({ALLOC_W{first_free_select[k]}} & alloc_reg[k]);
      last_free_alloc  = last_free_alloc | ({ALLOC_W{last_free_select[k]}} & alloc_reg[k]);
    end
  end

  wire any_free = |free_vector;

  // ==========================================================================
  // Stage 2: half-used slots and free pairs
  // ==========================================================================
  // An ordinary chunk takes a free slot whose partner is in use before a slot
  // of a free pair, and an exact chunk takes a free pair, named by its even
  // slot. Both vectors come straight from the in-use flops, beside the free
  // search, and each offers its lowest and highest entry.

  function [SLOTS-1:0] lowest;
    input [SLOTS-1:0] vector;
    lowest = vector & (~vector + {{(SLOTS - 1) {1'b0}}, 1'b1});
  endfunction

  function [SLOTS-1:0] reversed;
    input [SLOTS-1:0] vector;
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) reversed[i] = vector[SLOTS-1-i];
  endfunction

  // Slot and allocation number of a one-hot select
  function [SLOT_W-1:0] index_of;
    input [SLOTS-1:0] select;
    integer i;
    begin
      index_of = {SLOT_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) index_of = index_of | ({SLOT_W{select[i]}} & i[SLOT_W-1:0]);
    end
  endfunction

  function [ALLOC_W-1:0] alloc_of;
    input [SLOTS-1:0] select;
    input [SLOTS*ALLOC_W-1:0] allocs;
    integer i;
    begin
      alloc_of = {ALLOC_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        alloc_of = alloc_of | ({ALLOC_W{select[i]}} & allocs[i*ALLOC_W+:ALLOC_W]);
      end
    end
  endfunction

  reg [SLOTS*ALLOC_W-1:0] alloc_vector;
  reg [SLOTS-1:0] half_vector;
  reg [SLOTS-1:0] pair_vector;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      alloc_vector[k*ALLOC_W+:ALLOC_W] = alloc_reg[k];
      half_vector[k] = !in_use_reg[k] && in_use_reg[k^1];
      pair_vector[k] = !k[0] && !in_use_reg[k] && !in_use_reg[k^1];
    end
  end

  wire [SLOTS-1:0] half_lowest = lowest(half_vector);
  wire [SLOTS-1:0] half_highest = reversed(lowest(reversed(half_vector)));
  wire [SLOTS-1:0] pair_lowest = lowest(pair_vector);
  wire [SLOTS-1:0] pair_highest = reversed(lowest(reversed(pair_vector)));

  // The write of the previous decision is already in the flops
  assign last_partner_in_use = |(partner_of_last & in_use_reg);
  assign last_partner_alloc  = alloc_of(partner_of_last, alloc_vector);

  // ==========================================================================
  // Stage 3 registers
  // ==========================================================================

  reg s3_hit_reg;
  reg [SLOT_W-1:0] s3_hit_slot_reg;
  reg s3_in_use_reg;
  reg [STATE_W-1:0] s3_state_reg;
  reg [ALLOC_W-1:0] s3_alloc_reg;
  reg [COUNT_W-1:0] s3_count_reg;
  reg [MAX_MEMBERS-1:0] s3_bitmap_reg;
  reg s3_first_valid_reg;
  reg [SLOT_W-1:0] s3_first_slot_reg;
  reg [ALLOC_W-1:0] s3_first_alloc_reg;
  reg s3_second_valid_reg;
  reg [SLOT_W-1:0] s3_second_slot_reg;
  reg [ALLOC_W-1:0] s3_second_alloc_reg;

  always @(posedge clk) begin
    s3_hit_reg          <= s2_is_desc && (|hit_vector);
    s3_hit_slot_reg     <= read_index;
    s3_in_use_reg       <= read_in_use;
    s3_state_reg        <= phase_on_read ? phase_state_reg : read_state;
    s3_alloc_reg        <= read_alloc;
    s3_count_reg        <= read_count;
    s3_bitmap_reg       <= read_bitmap;
    s3_first_valid_reg  <= any_free;
    s3_first_slot_reg   <= first_free;
    s3_first_alloc_reg  <= first_free_alloc;
    s3_second_valid_reg <= any_free && (first_free != last_free);
    s3_second_slot_reg  <= last_free;
    s3_second_alloc_reg <= last_free_alloc;
  end

  assign s3_hit          = s3_hit_reg;
  assign s3_hit_slot     = s3_hit_slot_reg;
  assign s3_in_use       = s3_in_use_reg;
  assign s3_state        = s3_state_reg;
  assign s3_alloc        = s3_alloc_reg;
  assign s3_count        = s3_count_reg;
  assign s3_bitmap       = s3_bitmap_reg;
  assign s3_first_valid  = s3_first_valid_reg;
  assign s3_first_slot   = s3_first_slot_reg;
  assign s3_first_alloc  = s3_first_alloc_reg;
  assign s3_second_valid = s3_second_valid_reg;
  assign s3_second_slot  = s3_second_slot_reg;
  assign s3_second_alloc = s3_second_alloc_reg;

  // Record pair bit and the candidates of each kind
  reg s3_pair_reg;
  reg s3_half_first_valid_reg;
  reg s3_half_second_valid_reg;
  reg s3_pair_first_valid_reg;
  reg s3_pair_second_valid_reg;
  reg [SLOT_W-1:0] s3_half_first_slot_reg;
  reg [ALLOC_W-1:0] s3_half_first_alloc_reg;
  reg [SLOT_W-1:0] s3_half_second_slot_reg;
  reg [ALLOC_W-1:0] s3_half_second_alloc_reg;
  reg [SLOT_W-1:0] s3_pair_first_slot_reg;
  reg [ALLOC_W-1:0] s3_pair_first_alloc_reg;
  reg [SLOT_W-1:0] s3_pair_second_slot_reg;
  reg [ALLOC_W-1:0] s3_pair_second_alloc_reg;

  // A second candidate exists when a bit above the lowest is set
  always @(posedge clk) begin
    s3_pair_reg              <= read_pair;
    s3_half_first_valid_reg  <= |half_vector;
    s3_half_second_valid_reg <= |(half_vector & ~half_lowest);
    s3_pair_first_valid_reg  <= |pair_vector;
    s3_pair_second_valid_reg <= |(pair_vector & ~pair_lowest);
    s3_half_first_slot_reg   <= index_of(half_lowest);
    s3_half_first_alloc_reg  <= alloc_of(half_lowest, alloc_vector);
    s3_half_second_slot_reg  <= index_of(half_highest);
    s3_half_second_alloc_reg <= alloc_of(half_highest, alloc_vector);
    s3_pair_first_slot_reg   <= index_of(pair_lowest);
    s3_pair_first_alloc_reg  <= alloc_of(pair_lowest, alloc_vector);
    s3_pair_second_slot_reg  <= index_of(pair_highest);
    s3_pair_second_alloc_reg <= alloc_of(pair_highest, alloc_vector);
  end

  assign s3_pair              = s3_pair_reg;
  assign s3_half_first_valid  = s3_half_first_valid_reg;
  assign s3_half_second_valid = s3_half_second_valid_reg;
  assign s3_pair_first_valid  = s3_pair_first_valid_reg;
  assign s3_pair_second_valid = s3_pair_second_valid_reg;
  assign s3_half_first_slot   = s3_half_first_slot_reg;
  assign s3_half_first_alloc  = s3_half_first_alloc_reg;
  assign s3_half_second_slot  = s3_half_second_slot_reg;
  assign s3_half_second_alloc = s3_half_second_alloc_reg;
  assign s3_pair_first_slot   = s3_pair_first_slot_reg;
  assign s3_pair_first_alloc  = s3_pair_first_alloc_reg;
  assign s3_pair_second_slot  = s3_pair_second_slot_reg;
  assign s3_pair_second_alloc = s3_pair_second_alloc_reg;

endmodule

`default_nettype wire
