// ============================================================================
// kay_lane.v
// Port lane: decision pairing, look-ahead window, row issue
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_lane #(
    parameter PORTS      = 8,
    parameter LANES      = 128,
    parameter SLOTS      = 64,
    parameter PORT_INDEX = 0,
    parameter RPB        = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter INDEX_W    = (RPB > 1) ? $clog2(RPB) : 1,
    parameter ADDR_W     = $clog2(SLOTS * RPB)
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`KAY_PORT_W-1:0] phase,

    // Record from the ingress
    input wire                                          rec_valid,
    input wire [`KAY_PB_PKT_BLOCKS*`KAY_PB_BLOCK_W-1:0] rec_blocks,
    input wire [                      `KAY_COUNT_W-1:0] rec_count,
    input wire [                        `KAY_FMT_W-1:0] rec_fmt,
    input wire [                      `KAY_SCALE_W-1:0] rec_in_scale,
    input wire [                    `KAY_MEMBERS_W-1:0] rec_member_count,
    input wire [                        `KAY_FMT_W-1:0] rec_out_fmt,
    input wire [                      `KAY_SCALE_W-1:0] rec_out_scale,
    input wire [                     `KAY_REDUCE_W-1:0] rec_reduce,
    input wire                                          rec_kind,
    input wire                                          rec_range,

    // Decision for this port
    input wire                     dec_valid,
    input wire [              3:0] dec_opcode,
    input wire [`KAY_REASON_W-1:0] dec_outcome,
    input wire [  `KAY_SLOT_W-1:0] dec_slot,
    input wire [ `KAY_ALLOC_W-1:0] dec_alloc,
    input wire                     dec_fault,

    // Issue history of the bank reached next, from the following lane
    input  wire [                `KAY_BLOCK_CYCLES-2:0] near_valid,
    input  wire [(`KAY_BLOCK_CYCLES-1)*`KAY_SLOT_W-1:0] near_slot,
    input  wire [    (`KAY_BLOCK_CYCLES-1)*INDEX_W-1:0] near_index,
    output wire [                `KAY_BLOCK_CYCLES-2:0] ring_valid,
    output wire [(`KAY_BLOCK_CYCLES-1)*`KAY_SLOT_W-1:0] ring_slot,
    output wire [    (`KAY_BLOCK_CYCLES-1)*INDEX_W-1:0] ring_index,

    // Packet buffer
    output wire                            pb_rd_en,
    output wire [     `KAY_PB_BLOCK_W-1:0] pb_rd_block,
    output wire [      `KAY_PB_BEAT_W-1:0] pb_rd_beat,
    input  wire [`KAY_PB_WAYS*LANES*8-1:0] pb_rd_data,
    input  wire [`KAY_PB_WAYS*LANES/4-1:0] pb_rd_side,
    output wire [      `KAY_PB_BLOCKS-1:0] pb_free_mask,

    // Op towards the rotator
    output wire                      op_valid,
    output wire                      op_kind,
    output wire [   `KAY_SLOT_W-1:0] op_slot,
    output wire [  `KAY_ALLOC_W-1:0] op_alloc,
    output wire [    `KAY_ROW_W-1:0] op_row,
    output wire [        ADDR_W-1:0] op_addr,
    output wire [`KAY_MEMBERS_W-1:0] op_member_count,
    output wire [    `KAY_FMT_W-1:0] op_out_fmt,
    output wire [  `KAY_SCALE_W-1:0] op_out_scale,
    output wire [  `KAY_SCALE_W-1:0] op_in_scale,
    output wire [ `KAY_REDUCE_W-1:0] op_reduce,
    output wire                      op_range,
    output wire [      LANES*32-1:0] op_data,

    output wire                   retire_valid,
    output wire [`KAY_SLOT_W-1:0] retire_slot
);

  localparam DATA_W = LANES * 8;
  localparam SIDE_W = LANES / 4;
  localparam ROW_W = LANES * 32;
  localparam HISTORY = `KAY_BLOCK_CYCLES - 1;
  localparam WINDOW = 4;
  localparam ROWS = `KAY_ROWS_MAX;
  localparam PENDING_W = PORTS * RPB;
  localparam CANDIDATE_W = WINDOW * RPB;
  localparam BLOCK_W = `KAY_PB_BLOCK_W;
  localparam BEAT_W = `KAY_PB_BEAT_W;
  localparam BLOCKS_W = `KAY_PB_PKT_BLOCKS * BLOCK_W;
  localparam ELEM_W = 8;
  localparam FIFO_DEPTH = 8;
  localparam HALF_BLOCK_ROWS = `KAY_PB_BLOCK_BEATS / 2;
  localparam WIDE_BLOCK_ROWS = `KAY_PB_BLOCK_BEATS / 4;

  // Cycles from the choice to the bank input: buffer read, upcast, rotator
  localparam ISSUE_LEAD = 3;

  localparam REC_W = BLOCKS_W + `KAY_COUNT_W + `KAY_FMT_W + `KAY_SCALE_W + `KAY_MEMBERS_W +
      `KAY_FMT_W + `KAY_SCALE_W + `KAY_REDUCE_W + 1 + 1;
  localparam DEC_W = 1 + `KAY_SLOT_W + `KAY_ALLOC_W;
  localparam INFO_W = `KAY_SLOT_W + `KAY_ALLOC_W + 1 + 1 + `KAY_FMT_W + `KAY_SCALE_W +
      `KAY_MEMBERS_W + `KAY_FMT_W + `KAY_SCALE_W + `KAY_REDUCE_W + BLOCKS_W + `KAY_PB_BLOCKS +
      `KAY_ROW_W + ELEM_W;
  localparam SEL_W = INFO_W - BLOCKS_W;

  localparam [31:0] PORTS_VALUE = PORTS;
  localparam [31:0] NEXT_BANK_VALUE = (PORT_INDEX + ISSUE_LEAD + 1) % PORTS;
  localparam [31:0] FIRST_BANK_VALUE = (PORT_INDEX + ISSUE_LEAD) % PORTS;
  localparam [31:0] LANES_VALUE = LANES;
  localparam [31:0] RPB_VALUE = RPB;
  localparam [`KAY_PORT_W:0] PORT_COUNT = PORTS_VALUE[`KAY_PORT_W:0];
  localparam [`KAY_PORT_W:0] NEXT_BANK_OFFSET = NEXT_BANK_VALUE[`KAY_PORT_W:0];
  localparam [`KAY_PORT_W-1:0] FIRST_BANK = FIRST_BANK_VALUE[`KAY_PORT_W-1:0];
  localparam [ELEM_W-1:0] FULL_ROW = LANES_VALUE[ELEM_W-1:0];
  localparam [ADDR_W-1:0] ADDR_RPB = RPB_VALUE[ADDR_W-1:0];
  localparam SLOT_BITS = $clog2(SLOTS);

  genvar row;
  genvar block;
  genvar entry;
  genvar bank;
  genvar depth;
  integer row_number;
  integer block_number;
  integer entry_number;
  integer bit_number;
  integer candidate_number;

  // ==========================================================================
  // Records and decisions
  // ==========================================================================

  wire rec_in_ready;
  wire rec_head_valid;
  wire [REC_W-1:0] rec_head;
  wire [3:0] rec_fill;
  wire dec_in_ready;
  wire dec_head_valid;
  wire [DEC_W-1:0] dec_head;
  wire [3:0] dec_fill;
  wire pair_take;

  wire [BLOCKS_W-1:0] head_blocks;
  wire [`KAY_COUNT_W-1:0] head_count;
  wire [`KAY_FMT_W-1:0] head_fmt;
  wire [`KAY_SCALE_W-1:0] head_in_scale;
  wire [`KAY_MEMBERS_W-1:0] head_member_count;
  wire [`KAY_FMT_W-1:0] head_out_fmt;
  wire [`KAY_SCALE_W-1:0] head_out_scale;
  wire [`KAY_REDUCE_W-1:0] head_reduce;
  wire head_kind;
  wire head_range;
  wire head_accepted;
  wire [`KAY_SLOT_W-1:0] head_slot;
  wire [`KAY_ALLOC_W-1:0] head_alloc;

  // Header-only packets hold no blocks and issue nothing, so neither their
  // record nor their decision is kept. Kept, a run of acknowledgements behind
  // a packet that waits for the window could overrun the FIFOs, whose depth
  // only the eight buffer blocks bound.
  wire rec_keep = rec_valid && (rec_count != {`KAY_COUNT_W{1'b0}});
  wire dec_header_only = (dec_opcode >= `KAY_OP_NACK_BUSY) && (dec_opcode <= `KAY_OP_ACK);
  wire dec_keep = dec_valid && !dec_header_only;

  // A fault decision has no record, because the ingress gave back the
  // packet's blocks itself
  wire dec_push = dec_keep && !dec_fault;

  kay_fifo #(
      .WIDTH(REC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_rec_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rec_keep),
      .in_ready(rec_in_ready),
      .in_data({
        rec_range,
        rec_kind,
        rec_reduce,
        rec_out_scale,
        rec_out_fmt,
        rec_member_count,
        rec_in_scale,
        rec_fmt,
        rec_count,
        rec_blocks
      }),
      .out_valid(rec_head_valid),
      .out_ready(pair_take),
      .out_data(rec_head),
      .count(rec_fill)
  );

  kay_fifo #(
      .WIDTH(DEC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_dec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_push),
      .in_ready (dec_in_ready),
      .in_data  ({dec_outcome == `KAY_RSN_ACCEPTED, dec_slot, dec_alloc}),
      .out_valid(dec_head_valid),
      .out_ready(pair_take),
      .out_data (dec_head),
      .count    (dec_fill)
  );

  assign {head_range, head_kind, head_reduce, head_out_scale, head_out_fmt, head_member_count,
          head_in_scale, head_fmt, head_count, head_blocks} = rec_head;
  assign {head_accepted, head_slot, head_alloc} = dec_head;

  // FIFO status is only watched by the bound checker
  wire unused_fifo_status = &{1'b0, rec_in_ready, dec_in_ready, rec_fill, dec_fill};

  // ==========================================================================
  // Head record geometry
  // ==========================================================================

  wire [ROWS-1:0] head_rows;
  wire [ROWS-1:0] head_last;
  wire [ROWS*ELEM_W-1:0] head_remain;
  wire [PENDING_W-1:0] head_pending;
  wire head_wide = (head_fmt == `KAY_FMT_FP32);
  wire head_half = (head_fmt == `KAY_FMT_BF16) || (head_fmt == `KAY_FMT_FP16);
  wire [`KAY_PB_PKT_BLOCKS-1:0] head_block_held;
  reg [`KAY_ROW_W-1:0] head_last_row;
  reg [ELEM_W-1:0] head_last_count;
  reg [`KAY_PB_BLOCKS-1:0] head_used;

  // Row r exists when count > r * LANES
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_head_row
      localparam [31:0] ROW_BASE_VALUE = row * LANES;
      localparam [`KAY_COUNT_W-1:0] ROW_BASE = ROW_BASE_VALUE[`KAY_COUNT_W-1:0];

      // The remainder of a last row is below LANES, so its low bits suffice
      assign head_rows[row] = (head_count > ROW_BASE);
      assign head_remain[row*ELEM_W+:ELEM_W] = head_count[ELEM_W-1:0] - ROW_BASE[ELEM_W-1:0];
      if (row == ROWS - 1) begin : g_top
        assign head_last[row] = head_rows[row];
      end else begin : g_inner
        assign head_last[row] = head_rows[row] && !head_rows[row+1];
      end
    end
  endgenerate

  // Last row and its element count
  always @(*) begin
    head_last_row   = {`KAY_ROW_W{1'b0}};
    head_last_count = {ELEM_W{1'b0}};
    for (row_number = 0; row_number < ROWS; row_number = row_number + 1) begin
      if (head_last[row_number]) begin
        head_last_row   = row_number[`KAY_ROW_W-1:0];
        head_last_count = head_remain[row_number*ELEM_W+:ELEM_W];
      end
    end
  end

  // Blocks held: one for an fp8 or MX packet, one per eight rows of a 16-bit
  // packet and one per four rows of fp32
  generate
    for (block = 0; block < `KAY_PB_PKT_BLOCKS; block = block + 1) begin : g_head_block
      if (block == 0) begin : g_first
        assign head_block_held[block] = 1'b1;
      end else if (block * HALF_BLOCK_ROWS < ROWS) begin : g_half
        assign head_block_held[block] = (head_wide && head_rows[block*WIDE_BLOCK_ROWS]) ||
                                        (head_half && head_rows[block*HALF_BLOCK_ROWS]);
      end else begin : g_wide
        assign head_block_held[block] = head_wide && head_rows[block*WIDE_BLOCK_ROWS];
      end
    end
  endgenerate

  always @(*) begin
    head_used = {`KAY_PB_BLOCKS{1'b0}};
    for (block_number = 0; block_number < `KAY_PB_PKT_BLOCKS; block_number = block_number + 1) begin
      if (head_block_held[block_number]) begin
        head_used[head_blocks[block_number*BLOCK_W+:BLOCK_W]] = 1'b1;
      end
    end
  end

  // Pending rows grouped by bank, bit bank*RPB + r div PORTS for row r
  generate
    for (bank = 0; bank < PORTS; bank = bank + 1) begin : g_head_bank
      for (row = 0; row < RPB; row = row + 1) begin : g_head_index
        if (row * PORTS + bank < ROWS) begin : g_present
          assign head_pending[bank*RPB+row] = head_rows[row*PORTS+bank];
        end else begin : g_absent
          assign head_pending[bank*RPB+row] = 1'b0;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Pairing
  // ==========================================================================

  reg  [WINDOW-1:0] win_valid_reg;
  wire              window_room = !win_valid_reg[WINDOW-1];
  wire              pair_ready = rec_head_valid && dec_head_valid;
  wire              enter = pair_ready && head_accepted && window_room;
  wire              drop = pair_ready && !head_accepted;

  assign pair_take = enter || drop;

  // The slot leads an entry, and the fields of the read address end it
  wire [INFO_W-1:0] head_info = {
    head_slot,
    head_alloc,
    head_kind,
    head_range,
    head_in_scale,
    head_member_count,
    head_out_fmt,
    head_out_scale,
    head_reduce,
    head_used,
    head_last_row,
    head_last_count,
    head_fmt,
    head_blocks
  };

  // ==========================================================================
  // Bank reached by this cycle's choice
  // ==========================================================================

  // The choice reaches the bank ISSUE_LEAD cycles later, when this lane
  // drives bank (PORT_INDEX + phase) mod PORTS.
  reg [`KAY_PORT_W-1:0] bank_reg;
  wire [`KAY_PORT_W:0] bank_sum = {1'b0, phase} + NEXT_BANK_OFFSET;
  wire [`KAY_PORT_W-1:0] bank_next = (bank_sum >= PORT_COUNT)
                                   ? bank_sum[`KAY_PORT_W-1:0] - PORT_COUNT[`KAY_PORT_W-1:0]
                                   : bank_sum[`KAY_PORT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg <= FIRST_BANK;
    end else begin
      bank_reg <= bank_next;
    end
  end

  // ==========================================================================
  // Row choice
  // ==========================================================================

  reg [WINDOW*PENDING_W-1:0] win_pending_reg;
  reg [WINDOW*INFO_W-1:0] win_info_reg;

  wire [CANDIDATE_W-1:0] candidates;
  wire [CANDIDATE_W-1:0] pick = candidates & (~candidates + {{(CANDIDATE_W - 1) {1'b0}}, 1'b1});
  wire issue = |candidates;
  wire [WINDOW-1:0] pick_entry;
  reg [RPB-1:0] pick_local;
  reg [INDEX_W-1:0] pick_index;
  reg [SEL_W-1:0] sel_info;

  generate
    for (entry = 0; entry < WINDOW; entry = entry + 1) begin : g_choice
      wire [PENDING_W-1:0] pending = win_pending_reg[entry*PENDING_W+:PENDING_W];
      wire [`KAY_SLOT_W-1:0] slot = win_info_reg[entry*INFO_W+INFO_W-1-:`KAY_SLOT_W];
      reg [RPB-1:0] pending_here;
      reg [RPB-1:0] blocked;
      integer bank_number;
      integer recent;
      integer position;

      // Rows of this entry for the connected bank
      always @(*) begin
        pending_here = {RPB{1'b0}};
        for (bank_number = 0; bank_number < PORTS; bank_number = bank_number + 1) begin
          if (bank_reg == bank_number[`KAY_PORT_W-1:0]) begin
            pending_here = pending[bank_number*RPB+:RPB];
          end
        end
      end

      // Bank rows issued to this bank in the last HISTORY cycles
      always @(*) begin
        blocked = {RPB{1'b0}};
        for (recent = 0; recent < HISTORY; recent = recent + 1) begin
          for (position = 0; position < RPB; position = position + 1) begin
            if (near_valid[recent] && (near_slot[recent*`KAY_SLOT_W+:`KAY_SLOT_W] == slot) &&
                (near_index[recent*INDEX_W+:INDEX_W] == position[INDEX_W-1:0])) begin
              blocked[position] = 1'b1;
            end
          end
        end
      end

      assign candidates[entry*RPB+:RPB] = win_valid_reg[entry] ? (pending_here & ~blocked)
                                                               : {RPB{1'b0}};
      assign pick_entry[entry] = |pick[entry*RPB+:RPB];
    end
  endgenerate

  // Chosen index and entry fields
  always @(*) begin
    pick_local = {RPB{1'b0}};
    sel_info   = {SEL_W{1'b0}};
    for (entry_number = 0; entry_number < WINDOW; entry_number = entry_number + 1) begin
      pick_local = pick_local | pick[entry_number*RPB+:RPB];
      if (pick_entry[entry_number]) begin
        sel_info = sel_info | win_info_reg[entry_number*INFO_W+BLOCKS_W+:SEL_W];
      end
    end
  end

  always @(*) begin
    pick_index = {INDEX_W{1'b0}};
    for (bit_number = 0; bit_number < RPB; bit_number = bit_number + 1) begin
      if (pick_local[bit_number]) begin
        pick_index = pick_index | bit_number[INDEX_W-1:0];
      end
    end
  end

  wire [   `KAY_SLOT_W-1:0] sel_slot;
  wire [  `KAY_ALLOC_W-1:0] sel_alloc;
  wire                      sel_kind;
  wire                      sel_range;
  wire [    `KAY_FMT_W-1:0] sel_fmt;
  wire [  `KAY_SCALE_W-1:0] sel_in_scale;
  wire [`KAY_MEMBERS_W-1:0] sel_member_count;
  wire [    `KAY_FMT_W-1:0] sel_out_fmt;
  wire [  `KAY_SCALE_W-1:0] sel_out_scale;
  wire [ `KAY_REDUCE_W-1:0] sel_reduce;
  wire [`KAY_PB_BLOCKS-1:0] sel_used;
  wire [    `KAY_ROW_W-1:0] sel_last_row;
  wire [        ELEM_W-1:0] sel_last_count;

  assign {sel_slot, sel_alloc, sel_kind, sel_range, sel_in_scale, sel_member_count, sel_out_fmt,
          sel_out_scale, sel_reduce, sel_used, sel_last_row, sel_last_count, sel_fmt} = sel_info;

  // ==========================================================================
  // Read address
  // ==========================================================================

  // The row, block and beat of every candidate are formed from bank_reg and
  // the window alone, and the pick only selects among them. This keeps the
  // format of the chosen entry off the path to pb_rd_block, the slowest of
  // the unit.
  wire [RPB*`KAY_ROW_W-1:0] index_row;
  wire [CANDIDATE_W*BLOCK_W-1:0] candidate_block;
  wire [CANDIDATE_W*BEAT_W-1:0] candidate_beat;
  reg [`KAY_ROW_W-1:0] sel_row;
  reg [BLOCK_W-1:0] read_block;
  reg [BEAT_W-1:0] read_beat;

  // Row r = index * PORTS + bank
  generate
    for (row = 0; row < RPB; row = row + 1) begin : g_index_row
      localparam [31:0] ROW_START_VALUE = row * PORTS;
      localparam [`KAY_ROW_W-1:0] ROW_START = ROW_START_VALUE[`KAY_ROW_W-1:0];

      assign index_row[row*`KAY_ROW_W+:`KAY_ROW_W] = ROW_START + {1'b0, bank_reg};
    end

    // An fp8 or MX row is one beat of the first block, a 16-bit row two
    // beats and an fp32 row the aligned group of four
    for (entry = 0; entry < WINDOW; entry = entry + 1) begin : g_address
      wire [BLOCKS_W-1:0] blocks = win_info_reg[entry*INFO_W+:BLOCKS_W];
      wire [`KAY_FMT_W-1:0] fmt = win_info_reg[entry*INFO_W+BLOCKS_W+:`KAY_FMT_W];
      wire wide = (fmt == `KAY_FMT_FP32);
      wire half = (fmt == `KAY_FMT_BF16) || (fmt == `KAY_FMT_FP16);

      for (row = 0; row < RPB; row = row + 1) begin : g_index
        localparam CANDIDATE = entry * RPB + row;

        wire [`KAY_ROW_W-1:0] number = index_row[row*`KAY_ROW_W+:`KAY_ROW_W];
        wire [1:0] part = wide ? number[3:2] : half ? {1'b0, number[3]} : 2'b00;

        assign candidate_block[CANDIDATE*BLOCK_W+:BLOCK_W] = blocks[part*BLOCK_W+:BLOCK_W];
        assign candidate_beat[CANDIDATE*BEAT_W+:BEAT_W] = wide ? {number[1:0], 2'b00}
                                                        : half ? {number[2:0], 1'b0}
                                                        : number;
      end
    end
  endgenerate

  always @(*) begin
    sel_row = {`KAY_ROW_W{1'b0}};
    for (bit_number = 0; bit_number < RPB; bit_number = bit_number + 1) begin
      if (pick_local[bit_number]) begin
        sel_row = sel_row | index_row[bit_number*`KAY_ROW_W+:`KAY_ROW_W];
      end
    end
  end

  always @(*) begin
    read_block = {BLOCK_W{1'b0}};
    read_beat  = {BEAT_W{1'b0}};
    for (
        candidate_number = 0;
        candidate_number < CANDIDATE_W;
        candidate_number = candidate_number + 1
    ) begin
      if (pick[candidate_number]) begin
        read_block = read_block | candidate_block[candidate_number*BLOCK_W+:BLOCK_W];
        read_beat  = read_beat | candidate_beat[candidate_number*BEAT_W+:BEAT_W];
      end
    end
  end

  wire [ELEM_W-1:0] sel_in_count = (sel_row == sel_last_row) ? sel_last_count : FULL_ROW;

  assign pb_rd_en    = issue;
  assign pb_rd_block = read_block;
  assign pb_rd_beat  = read_beat;

  // ==========================================================================
  // Window update
  // ==========================================================================

  // Clear the issued row, drop the entry whose last row went, close the gap,
  // and append the entering packet behind the remaining entries.
  wire [WINDOW*PENDING_W-1:0] pending_after;
  wire [          WINDOW-1:0] last_here;
  wire [          WINDOW-1:0] shift;
  wire [          WINDOW-2:0] valid_packed;
  wire                        remove = |last_here;

  generate
    for (entry = 0; entry < WINDOW; entry = entry + 1) begin : g_clear
      wire [PENDING_W-1:0] clear;

      for (bank = 0; bank < PORTS; bank = bank + 1) begin : g_bank
        assign clear[bank*RPB+:RPB] = (pick_entry[entry] && (bank_reg == bank)) ? pick_local
                                                                                 : {RPB{1'b0}};
      end

      assign pending_after[entry*PENDING_W+:PENDING_W] =
          win_pending_reg[entry*PENDING_W+:PENDING_W] & ~clear;
      assign last_here[entry] = pick_entry[entry] &&
          (pending_after[entry*PENDING_W+:PENDING_W] == {PENDING_W{1'b0}});

      if (entry == 0) begin : g_first
        assign shift[entry] = remove && pick_entry[entry];
      end else begin : g_later
        assign shift[entry] = remove && (shift[entry-1] || pick_entry[entry]);
      end
    end

    for (entry = 0; entry < WINDOW; entry = entry + 1) begin : g_next
      wire [PENDING_W-1:0] pending_moved;
      wire [INFO_W-1:0] info_moved;
      wire valid_moved;
      wire insert;

      if (entry == WINDOW - 1) begin : g_top
        assign pending_moved = shift[entry] ? {PENDING_W{1'b0}}
                                            : pending_after[entry*PENDING_W+:PENDING_W];
        assign info_moved = win_info_reg[entry*INFO_W+:INFO_W];
        assign valid_moved = shift[entry] ? 1'b0 : win_valid_reg[entry];
      end else begin : g_inner
        assign pending_moved = shift[entry] ? pending_after[(entry+1)*PENDING_W+:PENDING_W]
                                            : pending_after[entry*PENDING_W+:PENDING_W];
        assign info_moved = shift[entry] ? win_info_reg[(entry+1)*INFO_W+:INFO_W]
                                         : win_info_reg[entry*INFO_W+:INFO_W];
        assign valid_moved = shift[entry] ? win_valid_reg[entry+1] : win_valid_reg[entry];
      end

      if (entry < WINDOW - 1) begin : g_packed
        assign valid_packed[entry] = valid_moved;
      end

      if (entry == 0) begin : g_head
        assign insert = enter && !valid_moved;
      end else begin : g_tail
        assign insert = enter && valid_packed[entry-1] && !valid_moved;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          win_valid_reg[entry] <= 1'b0;
        end else begin
          win_valid_reg[entry] <= valid_moved || insert;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          win_pending_reg[entry*PENDING_W+:PENDING_W] <= {PENDING_W{1'b0}};
        end else begin
          win_pending_reg[entry*PENDING_W+:PENDING_W] <= insert ? head_pending : pending_moved;
        end
      end

      always @(posedge clk) begin
        win_info_reg[entry*INFO_W+:INFO_W] <= insert ? head_info : info_moved;
      end
    end
  endgenerate

  // ==========================================================================
  // Issue history ring
  // ==========================================================================

  // Entry 0 is this lane's own last choice. Entry k is the choice that the
  // k-th following lane made k+1 cycles ago, which went to the same bank as
  // the choice the previous lane makes now.
  reg [            HISTORY-1:0] ring_valid_reg;
  reg [HISTORY*`KAY_SLOT_W-1:0] ring_slot_reg;
  reg [    HISTORY*INDEX_W-1:0] ring_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_valid_reg[0] <= 1'b0;
    end else begin
      ring_valid_reg[0] <= issue;
    end
  end

  always @(posedge clk) begin
    ring_slot_reg[`KAY_SLOT_W-1:0] <= sel_slot;
    ring_index_reg[INDEX_W-1:0]    <= pick_index;
  end

  generate
    for (depth = 1; depth < HISTORY; depth = depth + 1) begin : g_ring
      always @(posedge clk) begin
        if (!rst_n) begin
          ring_valid_reg[depth] <= 1'b0;
        end else begin
          ring_valid_reg[depth] <= near_valid[depth-1];
        end
      end

      always @(posedge clk) begin
        ring_slot_reg[depth*`KAY_SLOT_W+:`KAY_SLOT_W] <= near_slot[(depth-1)*`KAY_SLOT_W+:`KAY_SLOT_W];
        ring_index_reg[depth*INDEX_W+:INDEX_W] <= near_index[(depth-1)*INDEX_W+:INDEX_W];
      end
    end
  endgenerate

  assign ring_valid = ring_valid_reg;
  assign ring_slot  = ring_slot_reg;
  assign ring_index = ring_index_reg;

  // ==========================================================================
  // Retire and free
  // ==========================================================================

  reg                      retire_valid_reg;
  reg [   `KAY_SLOT_W-1:0] retire_slot_reg;
  reg [`KAY_PB_BLOCKS-1:0] free_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg <= 1'b0;
      free_mask_reg    <= {`KAY_PB_BLOCKS{1'b0}};
    end else begin
      retire_valid_reg <= remove;
      free_mask_reg    <= (remove ? sel_used : {`KAY_PB_BLOCKS{1'b0}}) |
                          (drop ? head_used : {`KAY_PB_BLOCKS{1'b0}});
    end
  end

  always @(posedge clk) begin
    retire_slot_reg <= sel_slot;
  end

  assign retire_valid = retire_valid_reg;
  assign retire_slot  = retire_slot_reg;
  assign pb_free_mask = free_mask_reg;

  // ==========================================================================
  // Buffer read stage
  // ==========================================================================

  reg                      s1_valid_reg;
  reg                      s1_kind_reg;
  reg                      s1_range_reg;
  reg [   `KAY_SLOT_W-1:0] s1_slot_reg;
  reg [  `KAY_ALLOC_W-1:0] s1_alloc_reg;
  reg [    `KAY_ROW_W-1:0] s1_row_reg;
  reg [       INDEX_W-1:0] s1_index_reg;
  reg [`KAY_MEMBERS_W-1:0] s1_member_count_reg;
  reg [    `KAY_FMT_W-1:0] s1_out_fmt_reg;
  reg [  `KAY_SCALE_W-1:0] s1_out_scale_reg;
  reg [ `KAY_REDUCE_W-1:0] s1_reduce_reg;
  reg [    `KAY_FMT_W-1:0] s1_fmt_reg;
  reg [  `KAY_SCALE_W-1:0] s1_in_scale_reg;
  reg [        ELEM_W-1:0] s1_in_count_reg;
  reg [               1:0] s1_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    s1_kind_reg         <= sel_kind;
    s1_range_reg        <= sel_range;
    s1_slot_reg         <= sel_slot;
    s1_alloc_reg        <= sel_alloc;
    s1_row_reg          <= sel_row;
    s1_index_reg        <= pick_index;
    s1_member_count_reg <= sel_member_count;
    s1_out_fmt_reg      <= sel_out_fmt;
    s1_out_scale_reg    <= sel_out_scale;
    s1_reduce_reg       <= sel_reduce;
    s1_fmt_reg          <= sel_fmt;
    s1_in_scale_reg     <= sel_in_scale;
    s1_in_count_reg     <= sel_in_count;
    s1_way_reg          <= read_beat[1:0];
  end

  // The row's first beat is in way s1_way and a 16-bit row's second in the
  // way above it. Ways 2 and 3 matter to fp32 rows only.
  wire [DATA_W-1:0] s1_first = pb_rd_data[s1_way_reg*DATA_W+:DATA_W];
  wire [DATA_W-1:0] s1_second = pb_rd_data[{s1_way_reg[1], 1'b1}*DATA_W+:DATA_W];
  wire [ROW_W-1:0] upcast_in = {pb_rd_data[4*DATA_W-1:2*DATA_W], s1_second, s1_first};

  // Scale bytes of an MX row
  wire s1_mx = (s1_fmt_reg == `KAY_FMT_MX_E4M3) || (s1_fmt_reg == `KAY_FMT_MX_E5M2);
  wire [SIDE_W-1:0] s1_side = pb_rd_side[s1_way_reg*SIDE_W+:SIDE_W];
  wire [SIDE_W-1:0] upcast_scales = s1_mx ? s1_side : {SIDE_W{1'b0}};

  // Bank row slot * RPB + r div PORTS
  wire [ADDR_W-1:0] s1_slot_wide = {{(ADDR_W - SLOT_BITS) {1'b0}}, s1_slot_reg[SLOT_BITS-1:0]};
  wire [ADDR_W-1:0] s1_index_wide = {{(ADDR_W - INDEX_W) {1'b0}}, s1_index_reg};
  wire [ADDR_W-1:0] s1_addr = s1_slot_wide * ADDR_RPB + s1_index_wide;

  wire upcast_range;

  kay_upcast #(
      .LANES(LANES)
  ) u_upcast (
      .clk      (clk),
      .in_data  (upcast_in),
      .in_fmt   (s1_fmt_reg),
      .in_scale (s1_in_scale_reg),
      .in_count (s1_in_count_reg),
      .in_scales(upcast_scales),
      .out_data (op_data),
      .out_range(upcast_range)
  );

  // ==========================================================================
  // Upcast stage
  // ==========================================================================

  reg                      s2_valid_reg;
  reg                      s2_kind_reg;
  reg                      s2_range_reg;
  reg [   `KAY_SLOT_W-1:0] s2_slot_reg;
  reg [  `KAY_ALLOC_W-1:0] s2_alloc_reg;
  reg [    `KAY_ROW_W-1:0] s2_row_reg;
  reg [        ADDR_W-1:0] s2_addr_reg;
  reg [`KAY_MEMBERS_W-1:0] s2_member_count_reg;
  reg [    `KAY_FMT_W-1:0] s2_out_fmt_reg;
  reg [  `KAY_SCALE_W-1:0] s2_out_scale_reg;
  reg [  `KAY_SCALE_W-1:0] s2_in_scale_reg;
  reg [ `KAY_REDUCE_W-1:0] s2_reduce_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_kind_reg         <= s1_kind_reg;
    s2_range_reg        <= s1_range_reg;
    s2_slot_reg         <= s1_slot_reg;
    s2_alloc_reg        <= s1_alloc_reg;
    s2_row_reg          <= s1_row_reg;
    s2_addr_reg         <= s1_addr;
    s2_member_count_reg <= s1_member_count_reg;
    s2_out_fmt_reg      <= s1_out_fmt_reg;
    s2_out_scale_reg    <= s1_out_scale_reg;
    s2_in_scale_reg     <= s1_in_scale_reg;
    s2_reduce_reg       <= s1_reduce_reg;
  end

  assign op_valid        = s2_valid_reg;
  assign op_kind         = s2_kind_reg;
  assign op_slot         = s2_slot_reg;
  assign op_alloc        = s2_alloc_reg;
  assign op_row          = s2_row_reg;
  assign op_addr         = s2_addr_reg;
  assign op_member_count = s2_member_count_reg;
  assign op_out_fmt      = s2_out_fmt_reg;
  assign op_out_scale    = s2_out_scale_reg;
  assign op_in_scale     = s2_in_scale_reg;
  assign op_reduce       = s2_reduce_reg;
  assign op_range        = s2_range_reg || upcast_range;

endmodule

`default_nettype wire
