// ============================================================================
// kay_completion.v
// Slot completion, lane counts, aborts and replication requests
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion #(
    parameter PORTS = 8,
    parameter LANES = 128,
    parameter SLOTS = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Allocations
    input  wire                          alloc_valid,
    input  wire [       `KAY_SLOT_W-1:0] alloc_slot,
    input  wire [      `KAY_ALLOC_W-1:0] alloc_alloc,
    input  wire [      `KAY_GROUP_W-1:0] alloc_group,
    input  wire [      `KAY_CHUNK_W-1:0] alloc_chunk,
    input  wire [      `KAY_COUNT_W-1:0] alloc_count,
    input  wire [    `KAY_TIMEOUT_W-1:0] alloc_timeout,
    input  wire [                   1:0] alloc_out_fmt,
    input  wire [      `KAY_SCALE_W-1:0] alloc_out_scale,
    input  wire                          alloc_sat_policy,
    // Last member accepted
    input  wire                          full_valid,
    input  wire [       `KAY_SLOT_W-1:0] full_slot,
    input  wire [      `KAY_ALLOC_W-1:0] full_alloc,
    // Aborts applied by the tracker
    input  wire                          abort_valid,
    input  wire [       `KAY_SLOT_W-1:0] abort_slot,
    input  wire [      `KAY_ALLOC_W-1:0] abort_alloc,
    // Decisions
    input  wire                          dec_valid,
    input  wire [     `KAY_REASON_W-1:0] dec_outcome,
    input  wire [       `KAY_SLOT_W-1:0] dec_slot,
    input  wire [      `KAY_ALLOC_W-1:0] dec_alloc,
    // Lane retirements
    input  wire [             PORTS-1:0] retire_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] retire_slot,
    // Row events, one per bank
    input  wire [             PORTS-1:0] row_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] row_slot,
    input  wire [PORTS*`KAY_ALLOC_W-1:0] row_alloc,
    input  wire [  PORTS*`KAY_ROW_W-1:0] row_index,
    input  wire [             PORTS-1:0] row_saturated,
    // Uncorrectable operands
    input  wire [             PORTS-1:0] poison_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] poison_slot,
    input  wire [PORTS*`KAY_ALLOC_W-1:0] poison_alloc,
    // Abort requests
    output wire                          abreq_valid,
    input  wire                          abreq_ready,
    output wire [       `KAY_SLOT_W-1:0] abreq_slot,
    output wire [      `KAY_ALLOC_W-1:0] abreq_alloc,
    output wire                          abreq_force,
    // Replication requests
    output wire                          rep_valid,
    input  wire                          rep_ready,
    output wire [       `KAY_SLOT_W-1:0] rep_slot,
    output wire [      `KAY_ALLOC_W-1:0] rep_alloc,
    output wire                          rep_kind,
    output wire [      `KAY_GROUP_W-1:0] rep_group,
    output wire [      `KAY_CHUNK_W-1:0] rep_chunk,
    output wire [      `KAY_COUNT_W-1:0] rep_count,
    output wire [                   1:0] rep_out_fmt,
    output wire [      `KAY_SCALE_W-1:0] rep_out_scale,
    output wire                          rep_sat_policy,
    output wire [                   7:0] rep_flags
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam COUNT_W = `KAY_COUNT_W;
  localparam TIMEOUT_W = `KAY_TIMEOUT_W;
  localparam SCALE_W = `KAY_SCALE_W;
  localparam ROW_W = `KAY_ROW_W;
  localparam ROWS = `KAY_ROWS_MAX;
  localparam LANE_W = `KAY_MEMBERS_W;
  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam RETIRE_W = $clog2(PORTS + 1);

  // Cycles after the last retirement of an aborted slot until no op of it is
  // left in a bank pipeline
  localparam BANK_DRAIN = 12;
  localparam DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_LAST = BANK_DRAIN - 1;
  localparam [DRAIN_W-1:0] DRAIN_ONE = 1;

  // Request kinds
  localparam REQ_RESULT = 1'b0;
  localparam REQ_ABORT = 1'b1;

  // Slot states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_OPEN = 3'd1;
  localparam [STATE_W-1:0] ST_ABORTED = 3'd2;
  localparam [STATE_W-1:0] ST_READY = 3'd3;
  localparam [STATE_W-1:0] ST_SENT = 3'd4;

  // Replication record fields
  localparam SAT_LSB = 0;
  localparam SCALE_LSB = SAT_LSB + 1;
  localparam FMT_LSB = SCALE_LSB + SCALE_W;
  localparam COUNT_LSB = FMT_LSB + 2;
  localparam CHUNK_LSB = COUNT_LSB + COUNT_W;
  localparam GROUP_LSB = CHUNK_LSB + CHUNK_W;
  localparam RECORD_W = GROUP_LSB + GROUP_W;

  integer k;
  integer b;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  reg in_alloc_valid_reg;
  reg [SLOT_W-1:0] in_alloc_slot_reg;
  reg [ALLOC_W-1:0] in_alloc_alloc_reg;
  reg [GROUP_W-1:0] in_alloc_group_reg;
  reg [CHUNK_W-1:0] in_alloc_chunk_reg;
  reg [COUNT_W-1:0] in_alloc_count_reg;
  reg [TIMEOUT_W-1:0] in_alloc_timeout_reg;
  reg [1:0] in_alloc_out_fmt_reg;
  reg [SCALE_W-1:0] in_alloc_out_scale_reg;
  reg in_alloc_sat_policy_reg;
  reg in_full_valid_reg;
  reg [SLOT_W-1:0] in_full_slot_reg;
  reg [ALLOC_W-1:0] in_full_alloc_reg;
  reg in_abort_valid_reg;
  reg [SLOT_W-1:0] in_abort_slot_reg;
  reg [ALLOC_W-1:0] in_abort_alloc_reg;
  reg in_accept_valid_reg;
  reg [SLOT_W-1:0] in_accept_slot_reg;
  reg [ALLOC_W-1:0] in_accept_alloc_reg;
  reg [PORTS-1:0] in_retire_valid_reg;
  reg [PORTS*SLOT_W-1:0] in_retire_slot_reg;
  reg [PORTS-1:0] in_row_valid_reg;
  reg [PORTS*SLOT_W-1:0] in_row_slot_reg;
  reg [PORTS*ALLOC_W-1:0] in_row_alloc_reg;
  reg [PORTS*ROW_W-1:0] in_row_index_reg;
  reg [PORTS-1:0] in_row_saturated_reg;
  reg [PORTS-1:0] in_poison_valid_reg;
  reg [PORTS*SLOT_W-1:0] in_poison_slot_reg;
  reg [PORTS*ALLOC_W-1:0] in_poison_alloc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_alloc_valid_reg  <= 1'b0;
      in_full_valid_reg   <= 1'b0;
      in_abort_valid_reg  <= 1'b0;
      in_accept_valid_reg <= 1'b0;
      in_retire_valid_reg <= {PORTS{1'b0}};
      in_row_valid_reg    <= {PORTS{1'b0}};
      in_poison_valid_reg <= {PORTS{1'b0}};
    end else begin
      in_alloc_valid_reg  <= alloc_valid;
      in_full_valid_reg   <= full_valid;
      in_abort_valid_reg  <= abort_valid;
      in_accept_valid_reg <= dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED);
      in_retire_valid_reg <= retire_valid;
      in_row_valid_reg    <= row_valid;
      in_poison_valid_reg <= poison_valid;
    end
  end

  always @(posedge clk) begin
    in_alloc_slot_reg       <= alloc_slot;
    in_alloc_alloc_reg      <= alloc_alloc;
    in_alloc_group_reg      <= alloc_group;
    in_alloc_chunk_reg      <= alloc_chunk;
    in_alloc_count_reg      <= alloc_count;
    in_alloc_timeout_reg    <= alloc_timeout;
    in_alloc_out_fmt_reg    <= alloc_out_fmt;
    in_alloc_out_scale_reg  <= alloc_out_scale;
    in_alloc_sat_policy_reg <= alloc_sat_policy;
    in_full_slot_reg        <= full_slot;
    in_full_alloc_reg       <= full_alloc;
    in_abort_slot_reg       <= abort_slot;
    in_abort_alloc_reg      <= abort_alloc;
    in_accept_slot_reg      <= dec_slot;
    in_accept_alloc_reg     <= dec_alloc;
    in_retire_slot_reg      <= retire_slot;
    in_row_slot_reg         <= row_slot;
    in_row_alloc_reg        <= row_alloc;
    in_row_index_reg        <= row_index;
    in_row_saturated_reg    <= row_saturated;
    in_poison_slot_reg      <= poison_slot;
    in_poison_alloc_reg     <= poison_alloc;
  end

  // Rows of the new chunk, ceil(count / LANES) of them
  reg [ROWS-1:0] alloc_row_mask;

  always @* begin
    for (k = 0; k < ROWS; k = k + 1) begin
      alloc_row_mask[k] = ({20'd0, in_alloc_count_reg} > k * LANES);
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================

  reg [STATE_W-1:0] state_reg[0:SLOTS-1];
  reg [ALLOC_W-1:0] alloc_reg[0:SLOTS-1];
  reg [ROWS-1:0] row_mask_reg[0:SLOTS-1];
  reg [ROWS-1:0] row_done_reg[0:SLOTS-1];
  reg [LANE_W-1:0] lanes_reg[0:SLOTS-1];
  reg [DRAIN_W-1:0] drain_reg[0:SLOTS-1];
  reg [SLOTS-1:0] full_reg;
  reg [SLOTS-1:0] poison_reg;
  reg [SLOTS-1:0] saturated_reg;
  reg [SLOTS-1:0] kind_reg;
  reg [SLOTS-1:0] want_reg;
  reg [SLOTS-1:0] force_reg;
  reg [SLOTS-1:0] timeout_asked_reg;
  reg [SLOTS-1:0] poison_asked_reg;

  reg [STATE_W-1:0] state_next[0:SLOTS-1];
  reg [ALLOC_W-1:0] alloc_next[0:SLOTS-1];
  reg [ROWS-1:0] row_mask_next[0:SLOTS-1];
  reg [ROWS-1:0] row_done_next[0:SLOTS-1];
  reg [LANE_W-1:0] lanes_next[0:SLOTS-1];
  reg [DRAIN_W-1:0] drain_next[0:SLOTS-1];
  reg [SLOTS-1:0] full_next;
  reg [SLOTS-1:0] poison_next;
  reg [SLOTS-1:0] saturated_next;
  reg [SLOTS-1:0] kind_next;
  reg [SLOTS-1:0] want_next;
  reg [SLOTS-1:0] force_next;
  reg [SLOTS-1:0] timeout_asked_next;
  reg [SLOTS-1:0] poison_asked_next;

  wire expire_valid;
  wire [SLOT_W-1:0] expire_slot;
  wire [SLOTS-1:0] abort_grant;
  wire abort_load;
  wire [SLOTS-1:0] rep_grant;
  wire rep_pick;

  reg [SLOTS-1:0] watch;
  reg [SLOTS-1:0] ready;

  // Per-slot event matches
  reg alloc_here;
  reg [ALLOC_W-1:0] current_alloc;
  reg full_here;
  reg accept_here;
  reg abort_here;
  reg [RETIRE_W-1:0] retired;
  reg [ROWS-1:0] rows_here;
  reg saturated_here;
  reg poison_here;
  reg covered;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      alloc_here = in_alloc_valid_reg && (in_alloc_slot_reg == k[SLOT_W-1:0]);
      current_alloc = alloc_here ? in_alloc_alloc_reg : alloc_reg[k];
      full_here = in_full_valid_reg && (in_full_slot_reg == k[SLOT_W-1:0]) &&
                  (in_full_alloc_reg == current_alloc);
      accept_here = in_accept_valid_reg && (in_accept_slot_reg == k[SLOT_W-1:0]) &&
                    (in_accept_alloc_reg == current_alloc);
      abort_here = in_abort_valid_reg && (in_abort_slot_reg == k[SLOT_W-1:0]) &&
                   (in_abort_alloc_reg == alloc_reg[k]) && (state_reg[k] == ST_OPEN);

      retired = {RETIRE_W{1'b0}};
      rows_here = {ROWS{1'b0}};
      saturated_here = 1'b0;
      poison_here = 1'b0;
      for (b = 0; b < PORTS; b = b + 1) begin
        if (in_retire_valid_reg[b] && (in_retire_slot_reg[b*SLOT_W+:SLOT_W] == k[SLOT_W-1:0])) begin
          retired = retired + {{(RETIRE_W - 1) {1'b0}}, 1'b1};
        end
        if (in_row_valid_reg[b] && (in_row_slot_reg[b*SLOT_W+:SLOT_W] == k[SLOT_W-1:0]) &&
            (in_row_alloc_reg[b*ALLOC_W+:ALLOC_W] == alloc_reg[k])) begin
          rows_here[in_row_index_reg[b*ROW_W+:ROW_W]] = 1'b1;
          saturated_here = saturated_here | in_row_saturated_reg[b];
        end
        if (in_poison_valid_reg[b] && (in_poison_slot_reg[b*SLOT_W+:SLOT_W] == k[SLOT_W-1:0]) &&
            (in_poison_alloc_reg[b*ALLOC_W+:ALLOC_W] == alloc_reg[k])) begin
          poison_here = 1'b1;
        end
      end
      covered = ((row_done_reg[k] & row_mask_reg[k]) == row_mask_reg[k]);

      // Defaults
      state_next[k] = state_reg[k];
      alloc_next[k] = alloc_reg[k];
      row_mask_next[k] = row_mask_reg[k];
      row_done_next[k] = row_done_reg[k];
      lanes_next[k] = (alloc_here ? {LANE_W{1'b0}} : lanes_reg[k]) +
                      {{(LANE_W - 1) {1'b0}}, accept_here} - {{(LANE_W - RETIRE_W) {1'b0}}, retired};
      drain_next[k] = drain_reg[k];
      full_next[k] = full_reg[k];
      poison_next[k] = poison_reg[k];
      saturated_next[k] = saturated_reg[k];
      kind_next[k] = kind_reg[k];
      want_next[k] = want_reg[k] && !(abort_load && abort_grant[k]);
      force_next[k] = force_reg[k];
      timeout_asked_next[k] = timeout_asked_reg[k];
      poison_asked_next[k] = poison_asked_reg[k];

      if (alloc_here) begin
        state_next[k] = ST_OPEN;
        alloc_next[k] = in_alloc_alloc_reg;
        row_mask_next[k] = alloc_row_mask;
        row_done_next[k] = {ROWS{1'b0}};
        drain_next[k] = {DRAIN_W{1'b0}};
        full_next[k] = full_here;
        poison_next[k] = 1'b0;
        saturated_next[k] = 1'b0;
        kind_next[k] = REQ_RESULT;
        want_next[k] = 1'b0;
        force_next[k] = 1'b0;
        timeout_asked_next[k] = 1'b0;
        poison_asked_next[k] = 1'b0;
      end else begin
        case (state_reg[k])
          ST_OPEN: begin
            full_next[k] = full_reg[k] || full_here;
            row_done_next[k] = row_done_reg[k] | rows_here;
            saturated_next[k] = saturated_reg[k] || saturated_here;
            poison_next[k] = poison_reg[k] || poison_here;

            // A timeout request not yet sent is dropped once the last member is in
            if (full_here && !force_reg[k]) begin
              want_next[k] = 1'b0;
            end
            if (expire_valid && (expire_slot == k[SLOT_W-1:0]) && !full_here) begin
              want_next[k] = 1'b1;
              force_next[k] = 1'b0;
              timeout_asked_next[k] = 1'b1;
            end

            if (abort_here) begin
              state_next[k] = ST_ABORTED;
              want_next[k]  = 1'b0;
            end else if (full_reg[k] && covered) begin
              if (!poison_reg[k]) begin
                state_next[k] = ST_READY;
                kind_next[k]  = REQ_RESULT;
              end else if (!poison_asked_reg[k]) begin
                want_next[k] = 1'b1;
                force_next[k] = 1'b1;
                poison_asked_next[k] = 1'b1;
              end
            end
          end

          ST_ABORTED: begin
            if (lanes_reg[k] == {LANE_W{1'b0}}) begin
              drain_next[k] = drain_reg[k] + DRAIN_ONE;
              if (drain_reg[k] == DRAIN_LAST) begin
                state_next[k] = ST_READY;
                kind_next[k]  = REQ_ABORT;
              end
            end
          end

          ST_READY: begin
            if (rep_pick && rep_grant[k]) begin
              state_next[k] = ST_SENT;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // Slots the scanner checks, and slots waiting for the replicator
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      watch[k] = (state_reg[k] == ST_OPEN) && !full_reg[k] && !timeout_asked_reg[k];
      ready[k] = (state_reg[k] == ST_READY);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        state_reg[k] <= ST_IDLE;
        alloc_reg[k] <= {ALLOC_W{1'b0}};
        lanes_reg[k] <= {LANE_W{1'b0}};
        drain_reg[k] <= {DRAIN_W{1'b0}};
      end
      full_reg          <= {SLOTS{1'b0}};
      poison_reg        <= {SLOTS{1'b0}};
      saturated_reg     <= {SLOTS{1'b0}};
      kind_reg          <= {SLOTS{1'b0}};
      want_reg          <= {SLOTS{1'b0}};
      force_reg         <= {SLOTS{1'b0}};
      timeout_asked_reg <= {SLOTS{1'b0}};
      poison_asked_reg  <= {SLOTS{1'b0}};
    end else begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        state_reg[k] <= state_next[k];
        alloc_reg[k] <= alloc_next[k];
        lanes_reg[k] <= lanes_next[k];
        drain_reg[k] <= drain_next[k];
      end
      full_reg          <= full_next;
      poison_reg        <= poison_next;
      saturated_reg     <= saturated_next;
      kind_reg          <= kind_next;
      want_reg          <= want_next;
      force_reg         <= force_next;
      timeout_asked_reg <= timeout_asked_next;
      poison_asked_reg  <= poison_asked_next;
    end
  end

  // Row maps are written at allocation before they are read
  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      row_mask_reg[k] <= row_mask_next[k];
      row_done_reg[k] <= row_done_next[k];
    end
  end

  // ==========================================================================
  // Timeout scanner
  // ==========================================================================

  kay_completion_timer #(
      .SLOTS(SLOTS)
  ) u_timer (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (in_alloc_valid_reg),
      .wr_slot     (in_alloc_slot_reg),
      .wr_timeout  (in_alloc_timeout_reg),
      .watch       (watch),
      .expire_valid(expire_valid),
      .expire_slot (expire_slot)
  );

  // ==========================================================================
  // Abort requests
  // ==========================================================================

  reg abreq_valid_reg;
  reg [SLOT_W-1:0] abreq_slot_reg;
  reg [ALLOC_W-1:0] abreq_alloc_reg;
  reg abreq_force_reg;

  assign abort_load = (|want_reg) && (!abreq_valid_reg || abreq_ready);

  kay_rr_arb #(
      .N(SLOTS)
  ) u_abort_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_reg),
      .advance(abort_load),
      .grant  (abort_grant)
  );

  reg [ SLOT_W-1:0] abort_pick_slot;
  reg [ALLOC_W-1:0] abort_pick_alloc;

  always @* begin
    abort_pick_slot  = {SLOT_W{1'b0}};
    abort_pick_alloc = {ALLOC_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      abort_pick_slot  = abort_pick_slot | ({SLOT_W{abort_grant[k]}} & k[SLOT_W-1:0]);
      abort_pick_alloc = abort_pick_alloc | ({ALLOC_W{abort_grant[k]}} & alloc_reg[k]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      abreq_valid_reg <= 1'b0;
    end else if (abort_load) begin
      abreq_valid_reg <= 1'b1;
    end else if (abreq_ready) begin
      abreq_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (abort_load) begin
      abreq_slot_reg  <= abort_pick_slot;
      abreq_alloc_reg <= abort_pick_alloc;
      abreq_force_reg <= |(abort_grant & force_reg);
    end
  end

  assign abreq_valid = abreq_valid_reg;
  assign abreq_slot  = abreq_slot_reg;
  assign abreq_alloc = abreq_alloc_reg;
  assign abreq_force = abreq_force_reg;

  // ==========================================================================
  // Replication requests
  // ==========================================================================
  // A slot is picked only when the output register will be free one cycle
  // later, so the record read never has to wait.

  reg pick_valid_reg;
  reg [SLOT_W-1:0] pick_slot_reg;
  reg [ALLOC_W-1:0] pick_alloc_reg;
  reg pick_kind_reg;
  reg pick_saturated_reg;

  reg rep_valid_reg;
  reg [SLOT_W-1:0] rep_slot_reg;
  reg [ALLOC_W-1:0] rep_alloc_reg;
  reg rep_kind_reg;
  reg [RECORD_W-1:0] rep_record_reg;
  reg rep_saturated_reg;

  assign rep_pick = (|ready) && !pick_valid_reg && (!rep_valid_reg || rep_ready);

  kay_rr_arb #(
      .N(SLOTS)
  ) u_rep_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ready),
      .advance(rep_pick),
      .grant  (rep_grant)
  );

  reg [ SLOT_W-1:0] rep_pick_slot;
  reg [ALLOC_W-1:0] rep_pick_alloc;

  always @* begin
    rep_pick_slot  = {SLOT_W{1'b0}};
    rep_pick_alloc = {ALLOC_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      rep_pick_slot  = rep_pick_slot | ({SLOT_W{rep_grant[k]}} & k[SLOT_W-1:0]);
      rep_pick_alloc = rep_pick_alloc | ({ALLOC_W{rep_grant[k]}} & alloc_reg[k]);
    end
  end

  wire [RECORD_W-1:0] record_word;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(RECORD_W)
  ) u_record_ram (
      .clk(clk),
      .wr_en(in_alloc_valid_reg),
      .wr_addr(in_alloc_slot_reg[ADDR_W-1:0]),
      .wr_data({
        in_alloc_group_reg,
        in_alloc_chunk_reg,
        in_alloc_count_reg,
        in_alloc_out_fmt_reg,
        in_alloc_out_scale_reg,
        in_alloc_sat_policy_reg
      }),
      .rd_en(rep_pick),
      .rd_addr(rep_pick_slot[ADDR_W-1:0]),
      .rd_data(record_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      rep_valid_reg  <= 1'b0;
    end else begin
      pick_valid_reg <= rep_pick;
      if (pick_valid_reg) begin
        rep_valid_reg <= 1'b1;
      end else if (rep_ready) begin
        rep_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rep_pick) begin
      pick_slot_reg      <= rep_pick_slot;
      pick_alloc_reg     <= rep_pick_alloc;
      pick_kind_reg      <= |(rep_grant & kind_reg);
      pick_saturated_reg <= |(rep_grant & saturated_reg);
    end
    if (pick_valid_reg) begin
      rep_slot_reg      <= pick_slot_reg;
      rep_alloc_reg     <= pick_alloc_reg;
      rep_kind_reg      <= pick_kind_reg;
      rep_record_reg    <= record_word;
      rep_saturated_reg <= pick_saturated_reg && (pick_kind_reg == REQ_RESULT);
    end
  end

  assign rep_valid      = rep_valid_reg;
  assign rep_slot       = rep_slot_reg;
  assign rep_alloc      = rep_alloc_reg;
  assign rep_kind       = rep_kind_reg;
  assign rep_group      = rep_record_reg[GROUP_LSB+:GROUP_W];
  assign rep_chunk      = rep_record_reg[CHUNK_LSB+:CHUNK_W];
  assign rep_count      = rep_record_reg[COUNT_LSB+:COUNT_W];
  assign rep_out_fmt    = rep_record_reg[FMT_LSB+:2];
  assign rep_out_scale  = rep_record_reg[SCALE_LSB+:SCALE_W];
  assign rep_sat_policy = rep_record_reg[SAT_LSB];
  assign rep_flags      = {7'd0, rep_saturated_reg};

endmodule

`default_nettype wire
