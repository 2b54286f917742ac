// ============================================================================
// kay_completion.v
// Slot completion, tree exchanges, aborts and frees
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion #(
    parameter PORTS       = 8,
    parameter LANES       = 128,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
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
    input  wire [                   1:0] alloc_role,
    input  wire [       MAX_MEMBERS-1:0] alloc_children,
    input  wire [    `KAY_TIMEOUT_W-1:0] alloc_ptimeout,
    input  wire [      `KAY_RETRY_W-1:0] alloc_retry_limit,
    input  wire [      `KAY_DELAY_W-1:0] alloc_retry_delay,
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
    input  wire [                   3:0] dec_opcode,
    input  wire [       `KAY_SLOT_W-1:0] dec_slot,
    input  wire [      `KAY_ALLOC_W-1:0] dec_alloc,
    input  wire [       `KAY_RANK_W-1:0] dec_rank,
    input  wire                          dec_ecc_flag,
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
    output wire [       `KAY_WORK_W-1:0] rep_kind,
    output wire [      `KAY_GROUP_W-1:0] rep_group,
    output wire [      `KAY_CHUNK_W-1:0] rep_chunk,
    output wire [      `KAY_COUNT_W-1:0] rep_count,
    output wire [                   1:0] rep_out_fmt,
    output wire [      `KAY_SCALE_W-1:0] rep_out_scale,
    output wire                          rep_sat_policy,
    output wire [                   7:0] rep_flags,
    output wire [       MAX_MEMBERS-1:0] rep_members,
    // Copies taken by every port
    input  wire                          copied_valid,
    input  wire [       `KAY_SLOT_W-1:0] copied_slot,
    input  wire                          copied_ecc,
    // Slot phases
    output wire                          phase_valid,
    output wire [       `KAY_SLOT_W-1:0] phase_slot,
    output wire [      `KAY_ALLOC_W-1:0] phase_alloc,
    output wire [                   1:0] phase_state,
    // Frees
    output wire                          free_valid,
    input  wire                          free_ready,
    output wire [       `KAY_SLOT_W-1:0] free_slot,
    output wire [      `KAY_ALLOC_W-1:0] free_alloc,
    output wire                          free_completed,
    // Group events
    output wire                          gev_valid,
    output wire [      `KAY_GROUP_W-1:0] gev_group,
    output wire [      `KAY_CHUNK_W-1:0] gev_chunk,
    output wire                          gev_completed,
    output wire                          gev_aborted,
    output wire                          gev_saturated,
    output wire                          gev_ecc,
    output wire                          gev_tree_error
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam COUNT_W = `KAY_COUNT_W;
  localparam TIMEOUT_W = `KAY_TIMEOUT_W;
  localparam SCALE_W = `KAY_SCALE_W;
  localparam ROW_W = `KAY_ROW_W;
  localparam RANK_W = `KAY_RANK_W;
  localparam RETRY_W = `KAY_RETRY_W;
  localparam DELAY_W = `KAY_DELAY_W;
  localparam KIND_W = `KAY_WORK_W;
  localparam ROWS = `KAY_ROWS_MAX;
  localparam LANE_W = `KAY_MEMBERS_W;
  localparam MM = MAX_MEMBERS;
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
  localparam [STATE_W-1:0] ST_WAITING = 3'd5;
  localparam [STATE_W-1:0] ST_HOLDING = 3'd6;
  localparam [STATE_W-1:0] ST_RETAINED = 3'd7;

  localparam [RETRY_W-1:0] RETRY_ONE = 1;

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
  reg [1:0] in_alloc_role_reg;
  reg [MM-1:0] in_alloc_children_reg;
  reg [TIMEOUT_W-1:0] in_alloc_ptimeout_reg;
  reg [RETRY_W-1:0] in_alloc_retry_limit_reg;
  reg [DELAY_W-1:0] in_alloc_retry_delay_reg;
  reg in_full_valid_reg;
  reg [SLOT_W-1:0] in_full_slot_reg;
  reg [ALLOC_W-1:0] in_full_alloc_reg;
  reg in_abort_valid_reg;
  reg [SLOT_W-1:0] in_abort_slot_reg;
  reg [ALLOC_W-1:0] in_abort_alloc_reg;
  reg in_accept_valid_reg;
  reg [SLOT_W-1:0] in_accept_slot_reg;
  reg [ALLOC_W-1:0] in_accept_alloc_reg;
  reg in_dec_valid_reg;
  reg [`KAY_REASON_W-1:0] in_dec_outcome_reg;
  reg [3:0] in_dec_opcode_reg;
  reg [RANK_W-1:0] in_dec_rank_reg;
  reg in_dec_ecc_reg;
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

  // Acknowledgements carry no payload and never reach a lane
  wire dec_lane = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) && (dec_opcode != `KAY_OP_ACK);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_alloc_valid_reg  <= 1'b0;
      in_full_valid_reg   <= 1'b0;
      in_abort_valid_reg  <= 1'b0;
      in_accept_valid_reg <= 1'b0;
      in_dec_valid_reg    <= 1'b0;
      in_retire_valid_reg <= {PORTS{1'b0}};
      in_row_valid_reg    <= {PORTS{1'b0}};
      in_poison_valid_reg <= {PORTS{1'b0}};
    end else begin
      in_alloc_valid_reg  <= alloc_valid;
      in_full_valid_reg   <= full_valid;
      in_abort_valid_reg  <= abort_valid;
      in_accept_valid_reg <= dec_lane;
      in_dec_valid_reg    <= dec_valid;
      in_retire_valid_reg <= retire_valid;
      in_row_valid_reg    <= row_valid;
      in_poison_valid_reg <= poison_valid;
    end
  end

  always @(posedge clk) begin
    in_alloc_slot_reg        <= alloc_slot;
    in_alloc_alloc_reg       <= alloc_alloc;
    in_alloc_group_reg       <= alloc_group;
    in_alloc_chunk_reg       <= alloc_chunk;
    in_alloc_count_reg       <= alloc_count;
    in_alloc_timeout_reg     <= alloc_timeout;
    in_alloc_out_fmt_reg     <= alloc_out_fmt;
    in_alloc_out_scale_reg   <= alloc_out_scale;
    in_alloc_sat_policy_reg  <= alloc_sat_policy;
    in_alloc_role_reg        <= alloc_role;
    in_alloc_children_reg    <= alloc_children;
    in_alloc_ptimeout_reg    <= alloc_ptimeout;
    in_alloc_retry_limit_reg <= alloc_retry_limit;
    in_alloc_retry_delay_reg <= alloc_retry_delay;
    in_full_slot_reg         <= full_slot;
    in_full_alloc_reg        <= full_alloc;
    in_abort_slot_reg        <= abort_slot;
    in_abort_alloc_reg       <= abort_alloc;
    in_accept_slot_reg       <= dec_slot;
    in_accept_alloc_reg      <= dec_alloc;
    in_dec_outcome_reg       <= dec_outcome;
    in_dec_opcode_reg        <= dec_opcode;
    in_dec_rank_reg          <= dec_rank;
    in_dec_ecc_reg           <= dec_ecc_flag;
    in_retire_slot_reg       <= retire_slot;
    in_row_slot_reg          <= row_slot;
    in_row_alloc_reg         <= row_alloc;
    in_row_index_reg         <= row_index;
    in_row_saturated_reg     <= row_saturated;
    in_poison_slot_reg       <= poison_slot;
    in_poison_alloc_reg      <= poison_alloc;
  end

  // Rows of the new chunk, ceil(count / LANES) of them
  reg [ROWS-1:0] alloc_row_mask;

  always @* begin
    for (k = 0; k < ROWS; k = k + 1) begin
      alloc_row_mask[k] = ({20'd0, in_alloc_count_reg} > k * LANES);
    end
  end

  // Decisions that concern a tree exchange
  wire dec_accepted = in_dec_valid_reg && (in_dec_outcome_reg == `KAY_RSN_ACCEPTED);
  wire dec_result = dec_accepted && (in_dec_opcode_reg == `KAY_OP_RESULT);
  wire dec_ack = dec_accepted && (in_dec_opcode_reg == `KAY_OP_ACK);
  wire dec_replay = in_dec_valid_reg && (in_dec_outcome_reg == `KAY_RSN_REPLAY);
  wire dec_nack = in_dec_valid_reg && (in_dec_outcome_reg == `KAY_RSN_PARENT_NACK);
  wire nack_busy = dec_nack && (in_dec_opcode_reg == `KAY_OP_NACK_BUSY);
  wire nack_abort = dec_nack && (in_dec_opcode_reg == `KAY_OP_NACK_ABORT);
  wire nack_drain = dec_nack && (in_dec_opcode_reg == `KAY_OP_NACK_DRAIN);

  // Acknowledging child, one-hot
  reg [MM-1:0] ack_rank_hot;

  always @* begin
    for (k = 0; k < MM; k = k + 1) begin
      ack_rank_hot[k] = (in_dec_rank_reg == k[RANK_W-1:0]);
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

  // Tree exchange
  reg [SLOTS-1:0] uplink_reg;
  reg [SLOTS-1:0] children_reg;
  reg [SLOTS-1:0] parent_reg;
  reg [SLOTS-1:0] out_reg;
  reg [SLOTS-1:0] again_reg;
  reg [SLOTS-1:0] armed_reg;
  reg [SLOTS-1:0] counted_reg;
  reg [SLOTS-1:0] ecc_reg;
  reg [SLOTS-1:0] tree_error_reg;
  reg [RETRY_W-1:0] retries_reg[0:SLOTS-1];
  reg [RETRY_W-1:0] limit_reg[0:SLOTS-1];
  reg [MM-1:0] pending_reg[0:SLOTS-1];

  reg [SLOTS-1:0] uplink_next;
  reg [SLOTS-1:0] children_next;
  reg [SLOTS-1:0] parent_next;
  reg [SLOTS-1:0] out_next;
  reg [SLOTS-1:0] again_next;
  reg [SLOTS-1:0] armed_next;
  reg [SLOTS-1:0] counted_next;
  reg [SLOTS-1:0] ecc_next;
  reg [SLOTS-1:0] tree_error_next;
  reg [RETRY_W-1:0] retries_next[0:SLOTS-1];
  reg [RETRY_W-1:0] limit_next[0:SLOTS-1];
  reg [MM-1:0] pending_next[0:SLOTS-1];

  // Finish: a free to the tracker and a group event
  reg [SLOTS-1:0] free_want_reg;
  reg [SLOTS-1:0] free_done_reg;
  reg [SLOTS-1:0] ev_want_reg;
  reg [SLOTS-1:0] ev_completed_reg;
  reg [SLOTS-1:0] ev_aborted_reg;
  reg [SLOTS-1:0] ev_saturated_reg;
  reg [SLOTS-1:0] ev_ecc_reg;
  reg [SLOTS-1:0] ev_tree_error_reg;

  reg [SLOTS-1:0] free_want_next;
  reg [SLOTS-1:0] free_done_next;
  reg [SLOTS-1:0] ev_want_next;
  reg [SLOTS-1:0] ev_completed_next;
  reg [SLOTS-1:0] ev_aborted_next;
  reg [SLOTS-1:0] ev_saturated_next;
  reg [SLOTS-1:0] ev_ecc_next;
  reg [SLOTS-1:0] ev_tree_error_next;

  wire expire_valid;
  wire [SLOT_W-1:0] expire_slot;
  wire [SLOTS-1:0] abort_grant;
  wire abort_load;
  wire [SLOTS-1:0] rep_grant;
  wire rep_pick;
  wire [SLOTS-1:0] event_taken;
  wire [SLOTS-1:0] free_taken;
  wire handoff;
  wire [SLOT_W-1:0] handoff_slot;
  wire handoff_timed;

  reg [SLOTS-1:0] watch;
  reg [SLOTS-1:0] tree_watch;
  reg [SLOTS-1:0] ready;
  reg [KIND_W-1:0] slot_kind[0:SLOTS-1];
  reg [SLOTS-1:0] delay_start;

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
  reg dec_here;
  reg expire_here;
  reg copied_here;
  reg handoff_here;
  reg picked_here;
  reg resend_due;
  reg local_abort;
  reg replay_due;
  reg [MM-1:0] pending_after;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      alloc_here = in_alloc_valid_reg && (in_alloc_slot_reg == k[SLOT_W-1:0]);
      current_alloc = alloc_here ? in_alloc_alloc_reg : alloc_reg[k];
      full_here = in_full_valid_reg && (in_full_slot_reg == k[SLOT_W-1:0]) &&
                  (in_full_alloc_reg == current_alloc);
      accept_here = in_accept_valid_reg && (in_accept_slot_reg == k[SLOT_W-1:0]) &&
                    (in_accept_alloc_reg == current_alloc);
      abort_here = in_abort_valid_reg && (in_abort_slot_reg == k[SLOT_W-1:0]) &&
                   (in_abort_alloc_reg == alloc_reg[k]) &&
                   ((state_reg[k] == ST_OPEN) || (state_reg[k] == ST_WAITING) ||
                    (state_reg[k] == ST_HOLDING));
      dec_here = (in_accept_slot_reg == k[SLOT_W-1:0]) && (in_accept_alloc_reg == alloc_reg[k]) &&
          !alloc_here;
      expire_here = expire_valid && (expire_slot == k[SLOT_W-1:0]) && (watch[k] || tree_watch[k]);
      copied_here = copied_valid && (copied_slot == k[SLOT_W-1:0]) && out_reg[k];
      handoff_here = handoff && (handoff_slot == k[SLOT_W-1:0]);
      picked_here = rep_pick && rep_grant[k];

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
      pending_after = pending_reg[k] & ~({MM{dec_ack && dec_here}} & ack_rank_hot);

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

      uplink_next[k] = uplink_reg[k];
      children_next[k] = children_reg[k];
      parent_next[k] = parent_reg[k];
      out_next[k] = (out_reg[k] && !copied_here) || picked_here;
      again_next[k] = again_reg[k] && !picked_here;
      armed_next[k] = (armed_reg[k] || (handoff_here && handoff_timed)) && !picked_here;
      counted_next[k] = counted_reg[k];
      ecc_next[k] = ecc_reg[k];
      tree_error_next[k] = tree_error_reg[k];
      retries_next[k] = retries_reg[k];
      limit_next[k] = limit_reg[k];
      pending_next[k] = pending_after;
      delay_start[k] = 1'b0;

      free_want_next[k] = free_want_reg[k] && !free_taken[k];
      free_done_next[k] = free_done_reg[k];
      ev_want_next[k] = ev_want_reg[k] && !event_taken[k];
      ev_completed_next[k] = ev_completed_reg[k] && !event_taken[k];
      ev_aborted_next[k] = ev_aborted_reg[k] && !event_taken[k];
      ev_saturated_next[k] = ev_saturated_reg[k] && !event_taken[k];
      ev_ecc_next[k] = ev_ecc_reg[k] && !event_taken[k];
      ev_tree_error_next[k] = ev_tree_error_reg[k] && !event_taken[k];

      // A tree timer expiry in the cycle of a restart is stale
      resend_due = (nack_abort && dec_here) ||
          (expire_here && armed_reg[k] && !(handoff_here && handoff_timed));
      local_abort = (nack_drain && dec_here) || (copied_here && copied_ecc && !parent_reg[k]) ||
          ((resend_due || (nack_busy && dec_here)) && !again_reg[k] &&
           (retries_reg[k] == limit_reg[k]));
      replay_due = (dec_replay && dec_here) ||
          (expire_here && armed_reg[k] && !(handoff_here && handoff_timed));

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
        uplink_next[k] = (in_alloc_role_reg != `KAY_ROLE_ROOT);
        children_next[k] = |in_alloc_children_reg;
        parent_next[k] = 1'b0;
        out_next[k] = 1'b0;
        again_next[k] = 1'b0;
        armed_next[k] = 1'b0;
        counted_next[k] = 1'b0;
        ecc_next[k] = 1'b0;
        tree_error_next[k] = 1'b0;
        retries_next[k] = {RETRY_W{1'b0}};
        limit_next[k] = in_alloc_retry_limit_reg;
        pending_next[k] = in_alloc_children_reg;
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
            if (expire_here && !full_here) begin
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
            if (picked_here) begin
              if (kind_reg[k] == REQ_ABORT) begin
                state_next[k] = ST_SENT;
              end else if (uplink_reg[k] && !parent_reg[k]) begin
                // The parent's result is written over the partial row by row
                state_next[k] = ST_WAITING;
                row_done_next[k] = {ROWS{1'b0}};
                saturated_next[k] = 1'b0;
              end else if (children_reg[k]) begin
                // Replays to the children have a retry budget of their own
                state_next[k]   = ST_RETAINED;
                retries_next[k] = {RETRY_W{1'b0}};
              end else begin
                state_next[k] = ST_SENT;
              end
            end
          end

          ST_SENT: begin
            if (copied_here) begin
              free_want_next[k] = 1'b1;
              free_done_next[k] = (kind_reg[k] == REQ_RESULT);
              ev_want_next[k] = 1'b1;
              ev_completed_next[k] = (kind_reg[k] == REQ_RESULT);
              ev_aborted_next[k] = (kind_reg[k] == REQ_ABORT);
              ev_saturated_next[k] = (kind_reg[k] == REQ_RESULT) && saturated_reg[k];
              ev_ecc_next[k] = ecc_reg[k] || poison_reg[k] || copied_ecc;
              ev_tree_error_next[k] = tree_error_reg[k];
            end
          end

          ST_WAITING: begin
            row_done_next[k] = row_done_reg[k] | rows_here;
            if (abort_here) begin
              state_next[k] = ST_ABORTED;
              want_next[k]  = 1'b0;
            end else if (tree_error_reg[k]) begin
              // Committed to a local abort
            end else if (dec_result && dec_here) begin
              state_next[k] = ST_HOLDING;
              ecc_next[k]   = in_dec_ecc_reg;
              again_next[k] = 1'b0;
              armed_next[k] = 1'b0;
            end else if (local_abort) begin
              want_next[k] = 1'b1;
              force_next[k] = 1'b1;
              tree_error_next[k] = 1'b1;
              ecc_next[k] = copied_here && copied_ecc;
              again_next[k] = 1'b0;
              armed_next[k] = 1'b0;
            end else if (resend_due) begin
              if (!again_reg[k]) begin
                retries_next[k] = retries_reg[k] + RETRY_ONE;
              end
              again_next[k] = !picked_here;
              armed_next[k] = 1'b0;
            end else if (nack_busy && dec_here && !again_reg[k] && !handoff_here) begin
              delay_start[k] = 1'b1;
              armed_next[k]  = 1'b1;
            end
          end

          ST_HOLDING: begin
            row_done_next[k] = row_done_reg[k] | rows_here;
            saturated_next[k] = saturated_reg[k] || saturated_here;
            armed_next[k] = 1'b0;
            if (abort_here) begin
              state_next[k] = ST_ABORTED;
              want_next[k]  = 1'b0;
            end else if (covered) begin
              state_next[k]  = ST_READY;
              kind_next[k]   = REQ_RESULT;
              parent_next[k] = 1'b1;
            end
          end

          ST_RETAINED: begin
            // Every later copy of a result found with an uncorrectable error
            // is flagged from its header on
            ecc_next[k] = ecc_reg[k] || (copied_here && copied_ecc);
            if (copied_here && !counted_reg[k]) begin
              counted_next[k] = 1'b1;
              ev_want_next[k] = 1'b1;
              ev_completed_next[k] = 1'b1;
              ev_saturated_next[k] = saturated_reg[k];
              ev_ecc_next[k] = ecc_reg[k] || copied_ecc;
            end
            if (!tree_error_reg[k] && replay_due && !again_reg[k]) begin
              if (retries_reg[k] == limit_reg[k]) begin
                tree_error_next[k] = 1'b1;
              end else begin
                retries_next[k] = retries_reg[k] + RETRY_ONE;
                again_next[k]   = !picked_here;
              end
              armed_next[k] = 1'b0;
            end
            // No replay can be picked while none is due, so the free need
            // not wait for the pick
            if ((pending_after == {MM{1'b0}}) || tree_error_next[k]) begin
              again_next[k] = 1'b0;
              armed_next[k] = 1'b0;
              if (!again_reg[k] && (!out_reg[k] || copied_here)) begin
                state_next[k] = ST_SENT;
                free_want_next[k] = 1'b1;
                free_done_next[k] = 1'b1;
                if (tree_error_next[k]) begin
                  ev_want_next[k] = 1'b1;
                  ev_tree_error_next[k] = 1'b1;
                end
              end
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // Slots the scanners check, slots waiting for the replicator and their kinds
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      watch[k] = (state_reg[k] == ST_OPEN) && !full_reg[k] && !timeout_asked_reg[k];
      tree_watch[k] = armed_reg[k] &&
          (((state_reg[k] == ST_WAITING) && !tree_error_reg[k]) ||
           ((state_reg[k] == ST_RETAINED) && !tree_error_reg[k]));
      ready[k] = !out_reg[k] &&
          ((state_reg[k] == ST_READY) ||
           ((state_reg[k] == ST_WAITING) && again_reg[k] && !tree_error_reg[k]) ||
           ((state_reg[k] == ST_RETAINED) && again_reg[k]));
      if (state_reg[k] == ST_WAITING) begin
        slot_kind[k] = `KAY_WORK_PARTIAL;
      end else if (state_reg[k] == ST_RETAINED) begin
        slot_kind[k] = `KAY_WORK_REPLAY;
      end else if (kind_reg[k] == REQ_ABORT) begin
        slot_kind[k] = `KAY_WORK_ABORT;
      end else if (uplink_reg[k] && !parent_reg[k]) begin
        slot_kind[k] = `KAY_WORK_PARTIAL;
      end else begin
        slot_kind[k] = `KAY_WORK_RESULT;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        state_reg[k]   <= ST_IDLE;
        alloc_reg[k]   <= {ALLOC_W{1'b0}};
        lanes_reg[k]   <= {LANE_W{1'b0}};
        drain_reg[k]   <= {DRAIN_W{1'b0}};
        retries_reg[k] <= {RETRY_W{1'b0}};
      end
      full_reg          <= {SLOTS{1'b0}};
      poison_reg        <= {SLOTS{1'b0}};
      saturated_reg     <= {SLOTS{1'b0}};
      kind_reg          <= {SLOTS{1'b0}};
      want_reg          <= {SLOTS{1'b0}};
      force_reg         <= {SLOTS{1'b0}};
      timeout_asked_reg <= {SLOTS{1'b0}};
      poison_asked_reg  <= {SLOTS{1'b0}};
      uplink_reg        <= {SLOTS{1'b0}};
      children_reg      <= {SLOTS{1'b0}};
      parent_reg        <= {SLOTS{1'b0}};
      out_reg           <= {SLOTS{1'b0}};
      again_reg         <= {SLOTS{1'b0}};
      armed_reg         <= {SLOTS{1'b0}};
      counted_reg       <= {SLOTS{1'b0}};
      ecc_reg           <= {SLOTS{1'b0}};
      tree_error_reg    <= {SLOTS{1'b0}};
      free_want_reg     <= {SLOTS{1'b0}};
      free_done_reg     <= {SLOTS{1'b0}};
      ev_want_reg       <= {SLOTS{1'b0}};
      ev_completed_reg  <= {SLOTS{1'b0}};
      ev_aborted_reg    <= {SLOTS{1'b0}};
      ev_saturated_reg  <= {SLOTS{1'b0}};
      ev_ecc_reg        <= {SLOTS{1'b0}};
      ev_tree_error_reg <= {SLOTS{1'b0}};
    end else begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        state_reg[k]   <= state_next[k];
        alloc_reg[k]   <= alloc_next[k];
        lanes_reg[k]   <= lanes_next[k];
        drain_reg[k]   <= drain_next[k];
        retries_reg[k] <= retries_next[k];
      end
      full_reg          <= full_next;
      poison_reg        <= poison_next;
      saturated_reg     <= saturated_next;
      kind_reg          <= kind_next;
      want_reg          <= want_next;
      force_reg         <= force_next;
      timeout_asked_reg <= timeout_asked_next;
      poison_asked_reg  <= poison_asked_next;
      uplink_reg        <= uplink_next;
      children_reg      <= children_next;
      parent_reg        <= parent_next;
      out_reg           <= out_next;
      again_reg         <= again_next;
      armed_reg         <= armed_next;
      counted_reg       <= counted_next;
      ecc_reg           <= ecc_next;
      tree_error_reg    <= tree_error_next;
      free_want_reg     <= free_want_next;
      free_done_reg     <= free_done_next;
      ev_want_reg       <= ev_want_next;
      ev_completed_reg  <= ev_completed_next;
      ev_aborted_reg    <= ev_aborted_next;
      ev_saturated_reg  <= ev_saturated_next;
      ev_ecc_reg        <= ev_ecc_next;
      ev_tree_error_reg <= ev_tree_error_next;
    end
  end

  // Row maps, limits and children are written at allocation before they are read
  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      row_mask_reg[k] <= row_mask_next[k];
      row_done_reg[k] <= row_done_next[k];
      limit_reg[k]    <= limit_next[k];
      pending_reg[k]  <= pending_next[k];
    end
  end

  // ==========================================================================
  // Timeout scanner
  // ==========================================================================

  // Busy retry delay of each slot, read with the decision
  wire [DELAY_W-1:0] delay_word;
  reg delay_start_any;
  reg [SLOT_W-1:0] delay_start_slot;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(DELAY_W)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (in_alloc_valid_reg),
      .wr_addr(in_alloc_slot_reg[ADDR_W-1:0]),
      .wr_data(in_alloc_retry_delay_reg),
      .rd_en  (dec_valid),
      .rd_addr(dec_slot[ADDR_W-1:0]),
      .rd_data(delay_word)
  );

  always @* begin
    delay_start_any  = |delay_start;
    delay_start_slot = in_accept_slot_reg;
  end

  wire [TIMEOUT_W-1:0] handoff_timeout;

  kay_completion_timer #(
      .SLOTS(SLOTS)
  ) u_timer (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (in_alloc_valid_reg),
      .wr_slot         (in_alloc_slot_reg),
      .wr_timeout      (in_alloc_timeout_reg),
      .tree_wr_en      (handoff && handoff_timed),
      .tree_wr_slot    (handoff_slot),
      .tree_wr_timeout (handoff_timeout),
      .delay_wr_en     (delay_start_any),
      .delay_wr_slot   (delay_start_slot),
      .delay_wr_timeout(delay_word),
      .watch           (watch),
      .tree_watch      (tree_watch),
      .expire_valid    (expire_valid),
      .expire_slot     (expire_slot)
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

  reg [SLOTS*ALLOC_W-1:0] slot_alloc;
  reg [SLOTS*KIND_W-1:0] kind_flat;
  reg [SLOTS*MM-1:0] pending_flat;
  reg [SLOTS-1:0] first;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_alloc[k*ALLOC_W+:ALLOC_W] = alloc_reg[k];
      kind_flat[k*KIND_W+:KIND_W] = slot_kind[k];
      pending_flat[k*MM+:MM] = pending_reg[k];
      first[k] = (state_reg[k] == ST_READY);
    end
  end

  kay_completion_request #(
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_request (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (in_alloc_valid_reg),
      .wr_index       (in_alloc_slot_reg[ADDR_W-1:0]),
      .wr_ptimeout    (in_alloc_ptimeout_reg),
      .wr_timeout     (in_alloc_timeout_reg),
      .wr_group       (in_alloc_group_reg),
      .wr_chunk       (in_alloc_chunk_reg),
      .wr_count       (in_alloc_count_reg),
      .wr_out_fmt     (in_alloc_out_fmt_reg),
      .wr_out_scale   (in_alloc_out_scale_reg),
      .wr_sat_policy  (in_alloc_sat_policy_reg),
      .ready          (ready),
      .slot_kind      (kind_flat),
      .slot_first     (first),
      .slot_children  (children_reg),
      .slot_saturated (saturated_reg),
      .slot_ecc       (ecc_reg),
      .slot_alloc     (slot_alloc),
      .slot_pending   (pending_flat),
      .grant          (rep_grant),
      .pick           (rep_pick),
      .handoff        (handoff),
      .handoff_slot   (handoff_slot),
      .handoff_timed  (handoff_timed),
      .handoff_timeout(handoff_timeout),
      .rep_valid      (rep_valid),
      .rep_ready      (rep_ready),
      .rep_slot       (rep_slot),
      .rep_alloc      (rep_alloc),
      .rep_kind       (rep_kind),
      .rep_group      (rep_group),
      .rep_chunk      (rep_chunk),
      .rep_count      (rep_count),
      .rep_out_fmt    (rep_out_fmt),
      .rep_out_scale  (rep_out_scale),
      .rep_sat_policy (rep_sat_policy),
      .rep_flags      (rep_flags),
      .rep_members    (rep_members),
      .phase_valid    (phase_valid),
      .phase_slot     (phase_slot),
      .phase_alloc    (phase_alloc),
      .phase_state    (phase_state)
  );

  // ==========================================================================
  // Frees and group events
  // ==========================================================================

  kay_completion_finish #(
      .SLOTS(SLOTS)
  ) u_finish (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (in_alloc_valid_reg),
      .wr_index        (in_alloc_slot_reg[ADDR_W-1:0]),
      .wr_group        (in_alloc_group_reg),
      .wr_chunk        (in_alloc_chunk_reg),
      .event_want      (ev_want_reg),
      .event_completed (ev_completed_reg),
      .event_aborted   (ev_aborted_reg),
      .event_saturated (ev_saturated_reg),
      .event_ecc       (ev_ecc_reg),
      .event_tree_error(ev_tree_error_reg),
      .free_want       (free_want_reg),
      .free_done       (free_done_reg),
      .slot_alloc      (slot_alloc),
      .event_taken     (event_taken),
      .free_taken      (free_taken),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_slot       (free_slot),
      .free_alloc      (free_alloc),
      .free_completed  (free_completed),
      .gev_valid       (gev_valid),
      .gev_group       (gev_group),
      .gev_chunk       (gev_chunk),
      .gev_completed   (gev_completed),
      .gev_aborted     (gev_aborted),
      .gev_saturated   (gev_saturated),
      .gev_ecc         (gev_ecc),
      .gev_tree_error  (gev_tree_error)
  );

endmodule

`default_nettype wire
