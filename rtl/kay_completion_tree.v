// ============================================================================
// kay_completion_tree.v
// Per-slot tree exchange state of the completion unit
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion_tree #(
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Allocation
    input  wire                         alloc_valid,
    input  wire [      `KAY_SLOT_W-1:0] alloc_slot,
    input  wire [                  1:0] alloc_role,
    input  wire [      MAX_MEMBERS-1:0] alloc_children,
    input  wire [     `KAY_RETRY_W-1:0] alloc_retry_limit,
    input  wire                         alloc_dual,
    // Decision
    input  wire                         dec_valid,
    input  wire [    `KAY_REASON_W-1:0] dec_outcome,
    input  wire [                  3:0] dec_opcode,
    input  wire [      `KAY_RANK_W-1:0] dec_rank,
    input  wire                         dec_ecc,
    input  wire                         dec_held,
    // Second-tree checks of the scanner
    input  wire                         expire_delay,
    input  wire                         expire_link,
    input  wire                         expire_bound,
    input  wire [      `KAY_SLOT_W-1:0] expire_slot,
    // Uplink of each partial, time bound start, and pending link decisions
    input  wire                         link_wr_valid,
    input  wire [      `KAY_SLOT_W-1:0] link_wr_slot,
    input  wire                         link_wr_value,
    input  wire                         bound_start,
    input  wire [      `KAY_SLOT_W-1:0] bound_start_slot,
    input  wire [            SLOTS-1:0] link_busy,
    // Per-slot events
    input  wire [            SLOTS-1:0] result_picked,
    input  wire [            SLOTS-1:0] picked,
    input  wire [            SLOTS-1:0] dec_hit,
    input  wire [            SLOTS-1:0] abort_hit,
    input  wire [            SLOTS-1:0] expire_hit,
    input  wire [            SLOTS-1:0] copied_hit,
    input  wire                         copied_ecc,
    input  wire [            SLOTS-1:0] covered,
    input  wire [            SLOTS-1:0] outstanding,
    input  wire                         handoff,
    input  wire [      `KAY_SLOT_W-1:0] handoff_slot,
    input  wire                         handoff_timed,
    // State
    output wire [          2*SLOTS-1:0] phase,
    output wire [            SLOTS-1:0] partial,
    output wire [            SLOTS-1:0] children,
    output wire [            SLOTS-1:0] ecc,
    output wire [            SLOTS-1:0] tree_error,
    output wire [SLOTS*MAX_MEMBERS-1:0] pending,
    output reg  [            SLOTS-1:0] tree_watch,
    output reg  [            SLOTS-1:0] resend,
    // Requests
    output reg  [            SLOTS-1:0] delay_start,
    output reg  [            SLOTS-1:0] hold_done,
    output reg  [            SLOTS-1:0] abort_ask,
    output reg  [            SLOTS-1:0] retain_count,
    output reg  [            SLOTS-1:0] retain_free,
    output reg  [            SLOTS-1:0] retain_error,
    // Second tree
    output reg  [            SLOTS-1:0] link_ask,
    output wire [            SLOTS-1:0] link_sent,
    output reg  [            SLOTS-1:0] link_watch,
    output reg  [            SLOTS-1:0] bound_watch
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam RANK_W = `KAY_RANK_W;
  localparam RETRY_W = `KAY_RETRY_W;
  localparam MM = MAX_MEMBERS;

  // Phases
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_NONE = 2'd0;
  localparam [PHASE_W-1:0] PH_WAITING = 2'd1;
  localparam [PHASE_W-1:0] PH_HOLDING = 2'd2;
  localparam [PHASE_W-1:0] PH_RETAINED = 2'd3;

  localparam [RETRY_W-1:0] RETRY_ONE = 1;

  integer k;

  // ==========================================================================
  // Decision decode
  // ==========================================================================

  wire dec_accepted = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED);
  wire dec_result = dec_accepted && (dec_opcode == `KAY_OP_RESULT);
  wire dec_ack = dec_accepted && (dec_opcode == `KAY_OP_ACK);
  wire dec_replay = dec_valid && (dec_outcome == `KAY_RSN_REPLAY);
  wire dec_nack = dec_valid && (dec_outcome == `KAY_RSN_PARENT_NACK);
  wire nack_busy = dec_nack && (dec_opcode == `KAY_OP_NACK_BUSY);
  wire nack_abort = dec_nack && (dec_opcode == `KAY_OP_NACK_ABORT);
  wire nack_drain = dec_nack && (dec_opcode == `KAY_OP_NACK_DRAIN);

  // Acknowledging child, one-hot
  reg [MM-1:0] ack_rank_hot;

  always @* begin
    for (k = 0; k < MM; k = k + 1) begin
      ack_rank_hot[k] = (dec_rank == k[RANK_W-1:0]);
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================

  reg [PHASE_W-1:0] phase_reg[0:SLOTS-1];
  reg [SLOTS-1:0] uplink_reg;
  reg [SLOTS-1:0] children_reg;
  reg [SLOTS-1:0] parent_reg;
  reg [SLOTS-1:0] again_reg;
  reg [SLOTS-1:0] armed_reg;
  reg [SLOTS-1:0] counted_reg;
  reg [SLOTS-1:0] ecc_reg;
  reg [SLOTS-1:0] tree_error_reg;
  reg [RETRY_W-1:0] retries_reg[0:SLOTS-1];
  reg [RETRY_W-1:0] limit_reg[0:SLOTS-1];
  reg [MM-1:0] pending_reg[0:SLOTS-1];
  reg [SLOTS-1:0] dual_reg;
  reg [SLOTS-1:0] sent_reg;
  reg [SLOTS-1:0] bound_reg;

  reg [PHASE_W-1:0] phase_next[0:SLOTS-1];
  reg [SLOTS-1:0] uplink_next;
  reg [SLOTS-1:0] children_next;
  reg [SLOTS-1:0] parent_next;
  reg [SLOTS-1:0] again_next;
  reg [SLOTS-1:0] armed_next;
  reg [SLOTS-1:0] counted_next;
  reg [SLOTS-1:0] ecc_next;
  reg [SLOTS-1:0] tree_error_next;
  reg [RETRY_W-1:0] retries_next[0:SLOTS-1];
  reg [RETRY_W-1:0] limit_next[0:SLOTS-1];
  reg [MM-1:0] pending_next[0:SLOTS-1];
  reg [SLOTS-1:0] dual_next;
  reg [SLOTS-1:0] sent_next;
  reg [SLOTS-1:0] bound_next;

  // Per-slot terms
  reg alloc_here;
  reg handoff_here;
  reg restarted;
  reg timer_due;
  reg abort_due;
  reg stale_due;
  reg bound_due;
  reg path_failed;
  reg counted;
  reg resend_due;
  reg replay_due;
  reg local_abort;
  reg expire_here;
  reg [MM-1:0] pending_after;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      alloc_here = alloc_valid && (alloc_slot == k[SLOT_W-1:0]);
      handoff_here = handoff && (handoff_slot == k[SLOT_W-1:0]);
      restarted = handoff_here && handoff_timed;
      pending_after = pending_reg[k] & ~({MM{dec_ack && dec_hit[k]}} & ack_rank_hot);
      expire_here = (expire_slot == k[SLOT_W-1:0]);

      // Defaults
      phase_next[k] = phase_reg[k];
      uplink_next[k] = uplink_reg[k];
      children_next[k] = children_reg[k];
      parent_next[k] = parent_reg[k];
      again_next[k] = again_reg[k] && !picked[k];
      armed_next[k] = (armed_reg[k] || restarted) && !picked[k];
      counted_next[k] = counted_reg[k];
      ecc_next[k] = ecc_reg[k];
      tree_error_next[k] = tree_error_reg[k];
      retries_next[k] = retries_reg[k];
      limit_next[k] = limit_reg[k];
      pending_next[k] = pending_after;
      dual_next[k] = dual_reg[k];
      sent_next[k] = (link_wr_valid && (link_wr_slot == k[SLOT_W-1:0])) ? link_wr_value : sent_reg[k];
      bound_next[k] = bound_reg[k] || (bound_start && (bound_start_slot == k[SLOT_W-1:0]));
      link_ask[k] = 1'b0;
      delay_start[k] = 1'b0;
      hold_done[k] = 1'b0;
      abort_ask[k] = 1'b0;
      retain_count[k] = 1'b0;
      retain_free[k] = 1'b0;
      retain_error[k] = 1'b0;

      // A tree timer expiry in the cycle of a restart is stale
      timer_due = expire_hit[k] && armed_reg[k] && !restarted;
      abort_due = nack_abort && dec_hit[k];

      // A second-tree slot resends without a count when its last partial
      // left on the other uplink, counts only the events that show its own
      // path failing, and ends at its time bound instead
      stale_due = expire_link && expire_here && link_watch[k];
      bound_due = expire_bound && expire_here && bound_watch[k];
      path_failed = (timer_due && !expire_delay) || (abort_due && !dec_held);
      resend_due = abort_due || timer_due || stale_due;
      counted = dual_reg[k] ? path_failed : (resend_due || (nack_busy && dec_hit[k]));

      local_abort = (nack_drain && dec_hit[k]) || (copied_hit[k] && copied_ecc && !parent_reg[k]) ||
          bound_due || (counted && !again_reg[k] && (retries_reg[k] == limit_reg[k]));
      replay_due = (dec_replay && dec_hit[k]) || timer_due;

      if (alloc_here) begin
        phase_next[k] = PH_NONE;
        uplink_next[k] = (alloc_role != `KAY_ROLE_ROOT);
        children_next[k] = |alloc_children;
        parent_next[k] = 1'b0;
        again_next[k] = 1'b0;
        armed_next[k] = 1'b0;
        counted_next[k] = 1'b0;
        ecc_next[k] = 1'b0;
        tree_error_next[k] = 1'b0;
        retries_next[k] = {RETRY_W{1'b0}};
        limit_next[k] = alloc_retry_limit;
        pending_next[k] = alloc_children;
        dual_next[k] = alloc_dual;
        sent_next[k] = 1'b0;
        bound_next[k] = 1'b0;
      end else begin
        case (phase_reg[k])
          PH_NONE: begin
            if (result_picked[k]) begin
              if (uplink_reg[k] && !parent_reg[k]) begin
                phase_next[k] = PH_WAITING;
              end else if (children_reg[k]) begin
                // Replays to the children have a retry budget of their own
                phase_next[k]   = PH_RETAINED;
                retries_next[k] = {RETRY_W{1'b0}};
              end
            end
          end

          PH_WAITING: begin
            // The tracker drops a local abort that it meets after accepting
            // the result, so the result wins over an abort already asked for
            if (abort_hit[k]) begin
              phase_next[k] = PH_NONE;
            end else if (dec_result && dec_hit[k]) begin
              phase_next[k] = PH_HOLDING;
              ecc_next[k] = dec_ecc;
              again_next[k] = 1'b0;
              armed_next[k] = 1'b0;
              tree_error_next[k] = 1'b0;
            end else if (tree_error_reg[k]) begin
              // Local abort asked, waiting for the tracker
            end else if (local_abort) begin
              abort_ask[k] = 1'b1;
              tree_error_next[k] = 1'b1;
              ecc_next[k] = copied_hit[k] && copied_ecc;
              again_next[k] = 1'b0;
              armed_next[k] = 1'b0;
              // The event that ends the chunk locally leaves the uplink alone
            end else if (resend_due) begin
              if (!again_reg[k] && counted) begin
                retries_next[k] = retries_reg[k] + RETRY_ONE;
              end
              // A pick in the cycle of a toggling event read the old uplink,
              // so the slot resends again after the link decision
              again_next[k] = !picked[k] || (dual_reg[k] && path_failed);
              armed_next[k] = 1'b0;
              link_ask[k]   = dual_reg[k] && path_failed;
            end else if (nack_busy && dec_hit[k] && !again_reg[k] && !handoff_here) begin
              delay_start[k] = 1'b1;
              armed_next[k]  = 1'b1;
            end
          end

          PH_HOLDING: begin
            armed_next[k] = 1'b0;
            if (covered[k]) begin
              phase_next[k]  = PH_NONE;
              parent_next[k] = 1'b1;
              hold_done[k]   = 1'b1;
            end
          end

          PH_RETAINED: begin
            // Every later copy of a result found with an uncorrectable error
            // is flagged from its header on
            ecc_next[k] = ecc_reg[k] || (copied_hit[k] && copied_ecc);
            if (copied_hit[k] && !counted_reg[k]) begin
              counted_next[k] = 1'b1;
              retain_count[k] = 1'b1;
            end
            if (!tree_error_reg[k] && replay_due && !again_reg[k]) begin
              if (retries_reg[k] == limit_reg[k]) begin
                tree_error_next[k] = 1'b1;
              end else begin
                retries_next[k] = retries_reg[k] + RETRY_ONE;
                again_next[k]   = !picked[k];
              end
              armed_next[k] = 1'b0;
            end
            // No replay can be picked while none is due, so the free need
            // not wait for the pick
            if ((pending_after == {MM{1'b0}}) || tree_error_next[k]) begin
              again_next[k] = 1'b0;
              armed_next[k] = 1'b0;
              if (!again_reg[k] && (!outstanding[k] || copied_hit[k])) begin
                phase_next[k]   = PH_NONE;
                retain_free[k]  = 1'b1;
                retain_error[k] = tree_error_next[k];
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
        phase_reg[k]   <= PH_NONE;
        retries_reg[k] <= {RETRY_W{1'b0}};
      end
      uplink_reg     <= {SLOTS{1'b0}};
      dual_reg       <= {SLOTS{1'b0}};
      sent_reg       <= {SLOTS{1'b0}};
      bound_reg      <= {SLOTS{1'b0}};
      children_reg   <= {SLOTS{1'b0}};
      parent_reg     <= {SLOTS{1'b0}};
      again_reg      <= {SLOTS{1'b0}};
      armed_reg      <= {SLOTS{1'b0}};
      counted_reg    <= {SLOTS{1'b0}};
      ecc_reg        <= {SLOTS{1'b0}};
      tree_error_reg <= {SLOTS{1'b0}};
    end else begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        phase_reg[k]   <= phase_next[k];
        retries_reg[k] <= retries_next[k];
      end
      uplink_reg     <= uplink_next;
      dual_reg       <= dual_next;
      sent_reg       <= sent_next;
      bound_reg      <= bound_next;
      children_reg   <= children_next;
      parent_reg     <= parent_next;
      again_reg      <= again_next;
      armed_reg      <= armed_next;
      counted_reg    <= counted_next;
      ecc_reg        <= ecc_next;
      tree_error_reg <= tree_error_next;
    end
  end

  // Limits and children are written at allocation before they are read
  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      limit_reg[k]   <= limit_next[k];
      pending_reg[k] <= pending_next[k];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      assign phase[slot*PHASE_W+:PHASE_W] = phase_reg[slot];
      assign pending[slot*MM+:MM] = pending_reg[slot];
    end
  endgenerate

  assign partial    = uplink_reg & ~parent_reg;
  assign children   = children_reg;
  assign ecc        = ecc_reg;
  assign tree_error = tree_error_reg;

  assign link_sent  = sent_reg;

  // Slots the tree timer watches and slots with a resend or replay due. A
  // second-tree resend waits for its link decision.
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      tree_watch[k] = armed_reg[k] && !tree_error_reg[k] &&
          ((phase_reg[k] == PH_WAITING) || (phase_reg[k] == PH_RETAINED));
      resend[k] = again_reg[k] &&
          (((phase_reg[k] == PH_WAITING) && !tree_error_reg[k] && !link_busy[k]) ||
           (phase_reg[k] == PH_RETAINED));
      link_watch[k] = dual_reg[k] && (phase_reg[k] == PH_WAITING) && !tree_error_reg[k] &&
          !again_reg[k] && !outstanding[k];
      bound_watch[k] = dual_reg[k] && bound_reg[k] && (phase_reg[k] == PH_WAITING) &&
          !tree_error_reg[k];
    end
  end

endmodule

`default_nettype wire
