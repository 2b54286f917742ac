// ============================================================================
// kay_completion_local.v
// Per-slot local completion, aborts and finish requests
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion_local #(
    parameter PORTS = 8,
    parameter LANES = 128,
    parameter SLOTS = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Registered events
    input  wire                          alloc_valid,
    input  wire [       `KAY_SLOT_W-1:0] alloc_slot,
    input  wire [      `KAY_ALLOC_W-1:0] alloc_alloc,
    input  wire [      `KAY_COUNT_W-1:0] alloc_count,
    input  wire                          full_valid,
    input  wire [       `KAY_SLOT_W-1:0] full_slot,
    input  wire [      `KAY_ALLOC_W-1:0] full_alloc,
    input  wire                          abort_valid,
    input  wire [       `KAY_SLOT_W-1:0] abort_slot,
    input  wire [      `KAY_ALLOC_W-1:0] abort_alloc,
    input  wire                          accept_valid,
    input  wire [       `KAY_SLOT_W-1:0] accept_slot,
    input  wire [      `KAY_ALLOC_W-1:0] accept_alloc,
    input  wire                          parent_valid,
    input  wire [       `KAY_SLOT_W-1:0] parent_slot,
    input  wire [      `KAY_ALLOC_W-1:0] parent_alloc,
    input  wire [             PORTS-1:0] retire_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] retire_slot,
    input  wire [             PORTS-1:0] row_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] row_slot,
    input  wire [PORTS*`KAY_ALLOC_W-1:0] row_alloc,
    input  wire [  PORTS*`KAY_ROW_W-1:0] row_index,
    input  wire [             PORTS-1:0] row_saturated,
    input  wire [             PORTS-1:0] row_range,
    input  wire [             PORTS-1:0] poison_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] poison_slot,
    input  wire [PORTS*`KAY_ALLOC_W-1:0] poison_alloc,
    // Timer, replicator copies and selections
    input  wire                          expire_valid,
    input  wire [       `KAY_SLOT_W-1:0] expire_slot,
    input  wire                          copied_valid,
    input  wire [       `KAY_SLOT_W-1:0] copied_slot,
    input  wire                          copied_ecc,
    input  wire                          copied_seq,
    input  wire [             SLOTS-1:0] partial_owed,
    input  wire [             SLOTS-1:0] picked,
    input  wire [             SLOTS-1:0] abort_taken,
    input  wire [             SLOTS-1:0] event_taken,
    input  wire [             SLOTS-1:0] free_taken,
    // Tree exchange
    input  wire [           2*SLOTS-1:0] tree_phase,
    input  wire [             SLOTS-1:0] tree_partial,
    input  wire [             SLOTS-1:0] tree_children,
    input  wire [             SLOTS-1:0] tree_ecc,
    input  wire [             SLOTS-1:0] tree_error,
    input  wire [             SLOTS-1:0] tree_watch,
    input  wire [             SLOTS-1:0] tree_resend,
    input  wire [             SLOTS-1:0] hold_done,
    input  wire [             SLOTS-1:0] abort_ask,
    input  wire [             SLOTS-1:0] retain_count,
    input  wire [             SLOTS-1:0] retain_free,
    input  wire [             SLOTS-1:0] retain_error,
    // Per-slot events
    output reg  [             SLOTS-1:0] result_picked,
    output reg  [             SLOTS-1:0] dec_hit,
    output reg  [             SLOTS-1:0] abort_hit,
    output reg  [             SLOTS-1:0] expire_hit,
    output reg  [             SLOTS-1:0] copied_hit,
    output reg  [             SLOTS-1:0] covered,
    // State
    output wire [SLOTS*`KAY_ALLOC_W-1:0] slot_alloc,
    output wire [             SLOTS-1:0] outstanding,
    output wire [             SLOTS-1:0] partial_void,
    output wire [             SLOTS-1:0] slot_seq,
    output wire [             SLOTS-1:0] saturated,
    output wire [             SLOTS-1:0] range,
    output reg  [             SLOTS-1:0] watch,
    output reg  [             SLOTS-1:0] ready,
    output reg  [             SLOTS-1:0] first,
    output reg  [ SLOTS*`KAY_WORK_W-1:0] slot_kind,
    // Requests
    output wire [             SLOTS-1:0] abort_want,
    output wire [             SLOTS-1:0] abort_force,
    output wire [             SLOTS-1:0] free_want,
    output wire [             SLOTS-1:0] free_done,
    output wire [             SLOTS-1:0] event_want,
    output wire [             SLOTS-1:0] event_completed,
    output wire [             SLOTS-1:0] event_aborted,
    output wire [             SLOTS-1:0] event_saturated,
    output wire [             SLOTS-1:0] event_range,
    output wire [             SLOTS-1:0] event_ecc,
    output wire [             SLOTS-1:0] event_tree_error
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam ROW_W = `KAY_ROW_W;
  localparam KIND_W = `KAY_WORK_W;
  localparam ROWS = `KAY_ROWS_MAX;
  localparam LANE_W = `KAY_MEMBERS_W;
  localparam RETIRE_W = $clog2(PORTS + 1);

  // Cycles after the last retirement of an aborted slot until no op of it is
  // left in a bank pipeline
  localparam BANK_DRAIN = 12 + `KAY_CONV_LAT;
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
  localparam [STATE_W-1:0] ST_TREE = 3'd5;

  // Tree phases
  localparam [1:0] PH_WAITING = 2'd1;
  localparam [1:0] PH_HOLDING = 2'd2;
  localparam [1:0] PH_RETAINED = 2'd3;

  integer k;
  integer b;

  // Rows of the new chunk, ceil(count / LANES) of them
  reg [ROWS-1:0] alloc_row_mask;

  always @* begin
    for (k = 0; k < ROWS; k = k + 1) begin
      alloc_row_mask[k] = ({20'd0, alloc_count} > k * LANES);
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
  reg [SLOTS-1:0] range_reg;
  reg [SLOTS-1:0] kind_reg;
  reg [SLOTS-1:0] want_reg;
  reg [SLOTS-1:0] force_reg;
  reg [SLOTS-1:0] timeout_asked_reg;
  reg [SLOTS-1:0] poison_asked_reg;
  reg [SLOTS-1:0] out_reg;
  reg [SLOTS-1:0] out_partial_reg;
  reg [SLOTS-1:0] seq_reg;
  reg [SLOTS-1:0] void_reg;

  reg [STATE_W-1:0] state_next[0:SLOTS-1];
  reg [ALLOC_W-1:0] alloc_next[0:SLOTS-1];
  reg [ROWS-1:0] row_mask_next[0:SLOTS-1];
  reg [ROWS-1:0] row_done_next[0:SLOTS-1];
  reg [LANE_W-1:0] lanes_next[0:SLOTS-1];
  reg [DRAIN_W-1:0] drain_next[0:SLOTS-1];
  reg [SLOTS-1:0] full_next;
  reg [SLOTS-1:0] poison_next;
  reg [SLOTS-1:0] saturated_next;
  reg [SLOTS-1:0] range_next;
  reg [SLOTS-1:0] kind_next;
  reg [SLOTS-1:0] want_next;
  reg [SLOTS-1:0] force_next;
  reg [SLOTS-1:0] timeout_asked_next;
  reg [SLOTS-1:0] poison_asked_next;
  reg [SLOTS-1:0] out_next;
  reg [SLOTS-1:0] out_partial_next;
  reg [SLOTS-1:0] seq_next;
  reg [SLOTS-1:0] void_next;

  // Finish: a free to the tracker and a group event
  reg [SLOTS-1:0] free_want_reg;
  reg [SLOTS-1:0] free_done_reg;
  reg [SLOTS-1:0] ev_want_reg;
  reg [SLOTS-1:0] ev_completed_reg;
  reg [SLOTS-1:0] ev_aborted_reg;
  reg [SLOTS-1:0] ev_saturated_reg;
  reg [SLOTS-1:0] ev_range_reg;
  reg [SLOTS-1:0] ev_ecc_reg;
  reg [SLOTS-1:0] ev_tree_error_reg;

  reg [SLOTS-1:0] free_want_next;
  reg [SLOTS-1:0] free_done_next;
  reg [SLOTS-1:0] ev_want_next;
  reg [SLOTS-1:0] ev_completed_next;
  reg [SLOTS-1:0] ev_aborted_next;
  reg [SLOTS-1:0] ev_saturated_next;
  reg [SLOTS-1:0] ev_range_next;
  reg [SLOTS-1:0] ev_ecc_next;
  reg [SLOTS-1:0] ev_tree_error_next;

  // ==========================================================================
  // Per-slot event matches
  // ==========================================================================

  reg [SLOTS-1:0] alloc_hit;
  reg [SLOTS-1:0] full_hit;
  reg [SLOTS-1:0] accept_hit;
  reg [SLOTS-1:0] saturated_hit;
  reg [SLOTS-1:0] range_hit;
  reg [SLOTS-1:0] poison_hit;
  reg [SLOTS-1:0] void_hit;
  reg [RETIRE_W-1:0] retired;
  reg [ROWS-1:0] rows_here[0:SLOTS-1];
  reg [ALLOC_W-1:0] current_alloc;
  reg [1:0] phase;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      phase = tree_phase[k*2+:2];
      alloc_hit[k] = alloc_valid && (alloc_slot == k[SLOT_W-1:0]);
      current_alloc = alloc_hit[k] ? alloc_alloc : alloc_reg[k];
      full_hit[k] = full_valid && (full_slot == k[SLOT_W-1:0]) && (full_alloc == current_alloc);
      accept_hit[k] = accept_valid && (accept_slot == k[SLOT_W-1:0]) &&
          (accept_alloc == current_alloc);
      abort_hit[k] = abort_valid && (abort_slot == k[SLOT_W-1:0]) &&
          (abort_alloc == alloc_reg[k]) &&
          ((state_reg[k] == ST_OPEN) ||
           ((state_reg[k] == ST_TREE) && (phase == PH_WAITING)));
      dec_hit[k] = (accept_slot == k[SLOT_W-1:0]) && (accept_alloc == alloc_reg[k]) &&
          !alloc_hit[k];
      expire_hit[k] = expire_valid && (expire_slot == k[SLOT_W-1:0]) && (watch[k] || tree_watch[k]);
      copied_hit[k] = copied_valid && (copied_slot == k[SLOT_W-1:0]) && out_reg[k] &&
          (copied_seq == seq_reg[k]);
      void_hit[k] = parent_valid && (parent_slot == k[SLOT_W-1:0]) &&
          (parent_alloc == alloc_reg[k]) && !alloc_hit[k] && (phase == PH_WAITING);
      result_picked[k] = !alloc_hit[k] && (state_reg[k] == ST_READY) && picked[k] &&
          (kind_reg[k] == REQ_RESULT);
      covered[k] = ((row_done_reg[k] & row_mask_reg[k]) == row_mask_reg[k]);

      retired = {RETIRE_W{1'b0}};
      rows_here[k] = {ROWS{1'b0}};
      saturated_hit[k] = 1'b0;
      range_hit[k] = 1'b0;
      poison_hit[k] = 1'b0;
      for (b = 0; b < PORTS; b = b + 1) begin
        if (retire_valid[b] && (retire_slot[b*SLOT_W+:SLOT_W] == k[SLOT_W-1:0])) begin
          retired = retired + {{(RETIRE_W - 1) {1'b0}}, 1'b1};
        end
        if (row_valid[b] && (row_slot[b*SLOT_W+:SLOT_W] == k[SLOT_W-1:0]) &&
            (row_alloc[b*ALLOC_W+:ALLOC_W] == alloc_reg[k])) begin
          rows_here[k][row_index[b*ROW_W+:ROW_W]] = 1'b1;
          saturated_hit[k] = saturated_hit[k] | row_saturated[b];
          range_hit[k] = range_hit[k] | row_range[b];
        end
        if (poison_valid[b] && (poison_slot[b*SLOT_W+:SLOT_W] == k[SLOT_W-1:0]) &&
            (poison_alloc[b*ALLOC_W+:ALLOC_W] == alloc_reg[k])) begin
          poison_hit[k] = 1'b1;
        end
      end

      lanes_next[k] = (alloc_hit[k] ? {LANE_W{1'b0}} : lanes_reg[k]) +
                      {{(LANE_W - 1) {1'b0}}, accept_hit[k]} -
                      {{(LANE_W - RETIRE_W) {1'b0}}, retired};
    end
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  reg [1:0] slot_phase;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_phase = tree_phase[k*2+:2];

      // Defaults
      state_next[k] = state_reg[k];
      alloc_next[k] = alloc_reg[k];
      row_mask_next[k] = row_mask_reg[k];
      row_done_next[k] = row_done_reg[k];
      drain_next[k] = drain_reg[k];
      full_next[k] = full_reg[k];
      poison_next[k] = poison_reg[k];
      saturated_next[k] = saturated_reg[k];
      range_next[k] = range_reg[k];
      kind_next[k] = kind_reg[k];
      want_next[k] = want_reg[k] && !abort_taken[k];
      force_next[k] = force_reg[k];
      timeout_asked_next[k] = timeout_asked_reg[k];
      poison_asked_next[k] = poison_asked_reg[k];
      out_next[k] = (out_reg[k] && !copied_hit[k]) || picked[k];
      out_partial_next[k] = picked[k] ? (slot_kind[k*KIND_W+:KIND_W] == `KAY_WORK_PARTIAL) :
          out_partial_reg[k];
      seq_next[k] = seq_reg[k] ^ picked[k];
      void_next[k] = void_reg[k] || void_hit[k];

      free_want_next[k] = free_want_reg[k] && !free_taken[k];
      free_done_next[k] = free_done_reg[k];
      ev_want_next[k] = ev_want_reg[k] && !event_taken[k];
      ev_completed_next[k] = ev_completed_reg[k] && !event_taken[k];
      ev_aborted_next[k] = ev_aborted_reg[k] && !event_taken[k];
      ev_saturated_next[k] = ev_saturated_reg[k] && !event_taken[k];
      ev_range_next[k] = ev_range_reg[k] && !event_taken[k];
      ev_ecc_next[k] = ev_ecc_reg[k] && !event_taken[k];
      ev_tree_error_next[k] = ev_tree_error_reg[k] && !event_taken[k];

      if (alloc_hit[k]) begin
        state_next[k] = ST_OPEN;
        alloc_next[k] = alloc_alloc;
        row_mask_next[k] = alloc_row_mask;
        row_done_next[k] = {ROWS{1'b0}};
        drain_next[k] = {DRAIN_W{1'b0}};
        full_next[k] = full_hit[k];
        poison_next[k] = 1'b0;
        saturated_next[k] = 1'b0;
        range_next[k] = 1'b0;
        kind_next[k] = REQ_RESULT;
        want_next[k] = 1'b0;
        force_next[k] = 1'b0;
        timeout_asked_next[k] = 1'b0;
        poison_asked_next[k] = 1'b0;
        out_next[k] = 1'b0;
        out_partial_next[k] = 1'b0;
        void_next[k] = 1'b0;
      end else begin
        case (state_reg[k])
          ST_OPEN: begin
            full_next[k] = full_reg[k] || full_hit[k];
            row_done_next[k] = row_done_reg[k] | rows_here[k];
            saturated_next[k] = saturated_reg[k] || saturated_hit[k];
            range_next[k] = range_reg[k] || range_hit[k];
            poison_next[k] = poison_reg[k] || poison_hit[k];

            // A timeout request not yet sent is dropped once the last member is in
            if (full_hit[k] && !force_reg[k]) begin
              want_next[k] = 1'b0;
            end
            if (expire_hit[k] && !full_hit[k]) begin
              want_next[k] = 1'b1;
              force_next[k] = 1'b0;
              timeout_asked_next[k] = 1'b1;
            end

            if (abort_hit[k]) begin
              state_next[k] = ST_ABORTED;
              want_next[k]  = 1'b0;
            end else if (full_reg[k] && covered[k]) begin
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
            if (picked[k]) begin
              if (kind_reg[k] == REQ_ABORT) begin
                state_next[k] = ST_SENT;
              end else if (tree_partial[k]) begin
                // The parent's result is written over the partial row by row
                state_next[k] = ST_TREE;
                row_done_next[k] = {ROWS{1'b0}};
                saturated_next[k] = 1'b0;
              end else if (tree_children[k]) begin
                state_next[k] = ST_TREE;
              end else begin
                state_next[k] = ST_SENT;
              end
            end
          end

          ST_SENT: begin
            if (copied_hit[k]) begin
              free_want_next[k] = 1'b1;
              free_done_next[k] = (kind_reg[k] == REQ_RESULT);
              ev_want_next[k] = 1'b1;
              ev_completed_next[k] = (kind_reg[k] == REQ_RESULT);
              ev_aborted_next[k] = (kind_reg[k] == REQ_ABORT);
              ev_saturated_next[k] = (kind_reg[k] == REQ_RESULT) && saturated_reg[k];
              ev_range_next[k] = (kind_reg[k] == REQ_RESULT) && range_reg[k];
              ev_ecc_next[k] = tree_ecc[k] || poison_reg[k] || copied_ecc;
              ev_tree_error_next[k] = tree_error[k];
            end
          end

          ST_TREE: begin
            // The own sum's range stays, and the parent's joins it with the
            // result-write rows
            if ((slot_phase == PH_WAITING) || (slot_phase == PH_HOLDING)) begin
              row_done_next[k] = row_done_reg[k] | rows_here[k];
              range_next[k] = range_reg[k] || range_hit[k];
            end
            if (slot_phase == PH_HOLDING) begin
              saturated_next[k] = saturated_reg[k] || saturated_hit[k];
            end

            // An abort request still here when the parent's result is
            // accepted is withdrawn. One already taken reaches the tracker
            // after the result's decision and is dropped there.
            if (abort_hit[k]) begin
              state_next[k] = ST_ABORTED;
              want_next[k]  = 1'b0;
            end else if (hold_done[k]) begin
              state_next[k] = ST_READY;
              kind_next[k]  = REQ_RESULT;
            end else if (void_hit[k]) begin
              want_next[k] = 1'b0;
            end else if (abort_ask[k]) begin
              want_next[k]  = 1'b1;
              force_next[k] = 1'b1;
            end

            if (retain_count[k]) begin
              ev_want_next[k] = 1'b1;
              ev_completed_next[k] = 1'b1;
              ev_saturated_next[k] = saturated_reg[k];
              ev_range_next[k] = range_reg[k];
              ev_ecc_next[k] = tree_ecc[k] || copied_ecc;
            end
            if (retain_free[k]) begin
              state_next[k] = ST_SENT;
              free_want_next[k] = 1'b1;
              free_done_next[k] = 1'b1;
              if (retain_error[k]) begin
                ev_want_next[k] = 1'b1;
                ev_tree_error_next[k] = 1'b1;
              end
            end
          end

          default: begin
          end
        endcase
      end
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
      range_reg         <= {SLOTS{1'b0}};
      kind_reg          <= {SLOTS{1'b0}};
      want_reg          <= {SLOTS{1'b0}};
      force_reg         <= {SLOTS{1'b0}};
      timeout_asked_reg <= {SLOTS{1'b0}};
      poison_asked_reg  <= {SLOTS{1'b0}};
      out_reg           <= {SLOTS{1'b0}};
      out_partial_reg   <= {SLOTS{1'b0}};
      seq_reg           <= {SLOTS{1'b0}};
      void_reg          <= {SLOTS{1'b0}};
      free_want_reg     <= {SLOTS{1'b0}};
      free_done_reg     <= {SLOTS{1'b0}};
      ev_want_reg       <= {SLOTS{1'b0}};
      ev_completed_reg  <= {SLOTS{1'b0}};
      ev_aborted_reg    <= {SLOTS{1'b0}};
      ev_saturated_reg  <= {SLOTS{1'b0}};
      ev_range_reg      <= {SLOTS{1'b0}};
      ev_ecc_reg        <= {SLOTS{1'b0}};
      ev_tree_error_reg <= {SLOTS{1'b0}};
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
      range_reg         <= range_next;
      kind_reg          <= kind_next;
      want_reg          <= want_next;
      force_reg         <= force_next;
      timeout_asked_reg <= timeout_asked_next;
      poison_asked_reg  <= poison_asked_next;
      out_reg           <= out_next;
      out_partial_reg   <= out_partial_next;
      seq_reg           <= seq_next;
      void_reg          <= void_next;
      free_want_reg     <= free_want_next;
      free_done_reg     <= free_done_next;
      ev_want_reg       <= ev_want_next;
      ev_completed_reg  <= ev_completed_next;
      ev_aborted_reg    <= ev_aborted_next;
      ev_saturated_reg  <= ev_saturated_next;
      ev_range_reg      <= ev_range_next;
      ev_ecc_reg        <= ev_ecc_next;
      ev_tree_error_reg <= ev_tree_error_next;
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
  // Outputs
  // ==========================================================================

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      assign slot_alloc[slot*ALLOC_W+:ALLOC_W] = alloc_reg[slot];
    end
  endgenerate

  assign outstanding      = out_reg;
  assign partial_void     = void_reg;
  assign slot_seq         = seq_reg;
  assign saturated        = saturated_reg;
  assign range            = range_reg;
  assign abort_want       = want_reg;
  assign abort_force      = force_reg;
  assign free_want        = free_want_reg & ~partial_owed;
  assign free_done        = free_done_reg;
  assign event_want       = ev_want_reg;
  assign event_completed  = ev_completed_reg;
  assign event_aborted    = ev_aborted_reg;
  assign event_saturated  = ev_saturated_reg;
  assign event_range      = ev_range_reg;
  assign event_ecc        = ev_ecc_reg;
  assign event_tree_error = ev_tree_error_reg;

  // Slots the timeout scanner checks, slots waiting for the replicator and
  // their kinds. A voided partial still at the replicator does not hold back
  // the slot's next request, whose own report is then awaited. A resend due
  // in the cycle after the parent's result is dropped.
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      watch[k] = (state_reg[k] == ST_OPEN) && !full_reg[k] && !timeout_asked_reg[k];
      ready[k] = (!out_reg[k] || (out_partial_reg[k] && void_reg[k])) &&
          ((state_reg[k] == ST_READY) ||
           ((state_reg[k] == ST_TREE) && tree_resend[k] &&
            !(void_reg[k] && (tree_phase[k*2+:2] == PH_WAITING))));
      first[k] = (state_reg[k] == ST_READY);
      if ((state_reg[k] == ST_TREE) && (tree_phase[k*2+:2] == PH_WAITING)) begin
        slot_kind[k*KIND_W+:KIND_W] = `KAY_WORK_PARTIAL;
      end else if ((state_reg[k] == ST_TREE) && (tree_phase[k*2+:2] == PH_RETAINED)) begin
        slot_kind[k*KIND_W+:KIND_W] = `KAY_WORK_REPLAY;
      end else if (kind_reg[k] == REQ_ABORT) begin
        slot_kind[k*KIND_W+:KIND_W] = `KAY_WORK_ABORT;
      end else if (tree_partial[k]) begin
        slot_kind[k*KIND_W+:KIND_W] = `KAY_WORK_PARTIAL;
      end else begin
        slot_kind[k*KIND_W+:KIND_W] = `KAY_WORK_RESULT;
      end
    end
  end

endmodule

`default_nettype wire
