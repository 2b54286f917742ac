// ============================================================================
// kay_completion_checker.sv
// Assertions for completion requests, lane counts and slot states
// ============================================================================

`include "kay_defs.vh"

module kay_completion_checker #(
    parameter int PORTS = 8,
    parameter int LANES = 128,
    parameter int SLOTS = 64,
    parameter int MAX_MEMBERS = 64
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         alloc_valid,
    input logic [      `KAY_SLOT_W-1:0] alloc_slot,
    input logic [     `KAY_ALLOC_W-1:0] alloc_alloc,
    input logic [      `KAY_RANK_W-1:0] alloc_owner,
    input logic [     `KAY_GROUP_W-1:0] alloc_group,
    input logic [                  1:0] alloc_role,
    input logic [   `KAY_TIMEOUT_W-1:0] alloc_ptimeout,
    input logic                         alloc_parent2_en,
    input logic                         full_valid,
    input logic [      `KAY_SLOT_W-1:0] full_slot,
    input logic [     `KAY_ALLOC_W-1:0] full_alloc,
    input logic                         abort_valid,
    input logic [      `KAY_SLOT_W-1:0] abort_slot,
    input logic [     `KAY_ALLOC_W-1:0] abort_alloc,
    input logic                         dec_valid,
    input logic [    `KAY_REASON_W-1:0] dec_outcome,
    input logic [                  3:0] dec_opcode,
    input logic [      `KAY_SLOT_W-1:0] dec_slot,
    input logic [     `KAY_ALLOC_W-1:0] dec_alloc,
    input logic [            PORTS-1:0] retire_valid,
    input logic [PORTS*`KAY_SLOT_W-1:0] retire_slot,
    input logic [            PORTS-1:0] row_valid,
    input logic [PORTS*`KAY_SLOT_W-1:0] row_slot,
    input logic [PORTS*`KAY_ALLOC_W-1:0] row_alloc,
    input logic [            PORTS-1:0] row_range,
    input logic [            PORTS-1:0] poison_valid,
    input logic                         abreq_valid,
    input logic                         abreq_ready,
    input logic [      `KAY_SLOT_W-1:0] abreq_slot,
    input logic [     `KAY_ALLOC_W-1:0] abreq_alloc,
    input logic                         abreq_force,
    input logic                         rep_valid,
    input logic                         rep_ready,
    input logic [      `KAY_SLOT_W-1:0] rep_slot,
    input logic [     `KAY_ALLOC_W-1:0] rep_alloc,
    input logic [      `KAY_WORK_W-1:0] rep_kind,
    input logic [     `KAY_GROUP_W-1:0] rep_group,
    input logic [     `KAY_CHUNK_W-1:0] rep_chunk,
    input logic [     `KAY_COUNT_W-1:0] rep_count,
    input logic [       `KAY_FMT_W-1:0] rep_out_fmt,
    input logic [     `KAY_SCALE_W-1:0] rep_out_scale,
    input logic                         rep_sat_policy,
    input logic [                  7:0] rep_flags,
    input logic [      MAX_MEMBERS-1:0] rep_members,
    input logic [      `KAY_RANK_W-1:0] rep_owner,
    input logic                         rep_link,
    input logic [  `KAY_LINK_GEN_W-1:0] rep_link_gen,
    input logic [      MAX_MEMBERS-1:0] rep_ranks,
    input logic                         rep_seq,
    input logic                         copied_valid,
    input logic [      `KAY_SLOT_W-1:0] copied_slot,
    input logic                         copied_seq,
    input logic [            SLOTS-1:0] partial_void,
    input logic [            SLOTS-1:0] partial_owed,
    input logic [            SLOTS-1:0] picked,
    input logic [SLOTS*`KAY_WORK_W-1:0] slot_kind,
    input logic                         phase_valid,
    input logic [      `KAY_SLOT_W-1:0] phase_slot,
    input logic [     `KAY_ALLOC_W-1:0] phase_alloc,
    input logic [                  1:0] phase_state,
    input logic                         free_valid,
    input logic                         free_ready,
    input logic [      `KAY_SLOT_W-1:0] free_slot,
    input logic [     `KAY_ALLOC_W-1:0] free_alloc,
    input logic                         free_completed,
    input logic                         gev_valid,
    input logic                         gev_completed,
    input logic                         gev_aborted,
    input logic                         gev_saturated,
    input logic                         gev_range,
    input logic [            SLOTS-1:0] want_reg,
    input logic [            SLOTS-1:0] force_reg,
    input logic [            SLOTS-1:0] full_reg,
    input logic                         in_abort_valid_reg,
    input logic [      `KAY_SLOT_W-1:0] in_abort_slot_reg,
    input logic [     `KAY_ALLOC_W-1:0] in_abort_alloc_reg,
    input logic [SLOTS*`KAY_ALLOC_W-1:0] slot_alloc,
    input logic [          2*SLOTS-1:0] tree_phase,
    input logic [            SLOTS-1:0] event_taken,
    input logic [            SLOTS-1:0] ev_aborted,
    input logic                         link_valid,
    input logic [     `KAY_GROUP_W-1:0] link_group,
    input logic                         link_load,
    input logic [                255:0] link_current,
    input logic [                511:0] link_gen,
    input logic                         tog_valid,
    input logic [     `KAY_GROUP_W-1:0] tog_group
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_abreq_hold :
  assert property (rst_n && abreq_valid && !abreq_ready |=> abreq_valid && $stable(
      {abreq_slot, abreq_alloc, abreq_force}
  ))
  else $error("completion: abort request withdrawn or changed");

  a_rep_hold :
  assert property (rst_n && rep_valid && !rep_ready |=> rep_valid && $stable(
      {
      rep_slot,
      rep_alloc,
      rep_kind,
      rep_group,
      rep_chunk,
      rep_count,
      rep_out_fmt,
      rep_out_scale,
      rep_sat_policy,
      rep_flags,
      rep_owner,
      rep_link,
      rep_link_gen,
      rep_ranks,
      rep_seq
  }
  ))
  else $error("completion: replication request withdrawn or changed");

  a_free_hold :
  assert property (rst_n && free_valid && !free_ready |=> free_valid && $stable(
      {free_slot, free_alloc, free_completed}
  ))
  else $error("completion: free request withdrawn or changed");

  a_phase_handoff :
  assert property (phase_valid |-> rep_valid && rep_ready && phase_slot == rep_slot &&
                   phase_alloc == rep_alloc &&
                   ((phase_state == `KAY_PHASE_WAITING && rep_kind == `KAY_WORK_PARTIAL) ||
                    (phase_state == `KAY_PHASE_RETAINED && rep_kind == `KAY_WORK_RESULT)))
  else $error("completion: phase %0d of slot %0d without its hand-off", phase_state, phase_slot);

  // Every request returns the owner of its slot's allocation
  logic [`KAY_RANK_W-1:0] slot_owner[SLOTS];

  always @(posedge clk) begin
    if (alloc_valid && 32'(alloc_slot) < SLOTS) slot_owner[alloc_slot] <= alloc_owner;
  end

  a_rep_owner :
  assert property (rep_valid |-> rep_owner == slot_owner[rep_slot])
  else $error("completion: slot %0d request with owner %0d, allocated with %0d", rep_slot,
              rep_owner, slot_owner[rep_slot]);

  a_members_replay :
  assert property (rep_valid && rep_kind != `KAY_WORK_REPLAY |-> rep_members == '0)
  else $error("completion: members %h named for kind %0d", rep_members, rep_kind);

  a_event_kind :
  assert property (gev_valid |-> !(gev_completed && gev_aborted) &&
                   !((gev_saturated || gev_range) && !gev_completed))
  else
    $error(
        "completion: event both completed and aborted, or saturated or range without completion"
    );

  a_abreq_slot :
  assert property (abreq_valid |-> abreq_slot < SLOTS)
  else $error("completion: abort request for slot %0d", abreq_slot);

  a_rep_slot :
  assert property (rep_valid |-> rep_slot < SLOTS)
  else $error("completion: replication request for slot %0d", rep_slot);

  // Results and replays carry saturated, ecc_error and range, a partial range alone
  localparam logic [7:0] RESULT_FLAGS = (8'd1 << `KAY_FLAG_SATURATED) |
      (8'd1 << `KAY_FLAG_ECC_ERROR) | (8'd1 << `KAY_FLAG_RANGE);
  localparam logic [7:0] PARTIAL_FLAGS = 8'd1 << `KAY_FLAG_RANGE;

  a_flags :
  assert property (rep_valid |-> rep_kind <= `KAY_WORK_REPLAY &&
                   rep_kind != `KAY_WORK_GROUP_BUSY &&
                   ((rep_kind == `KAY_WORK_RESULT || rep_kind == `KAY_WORK_REPLAY) ?
                    (rep_flags & ~RESULT_FLAGS) == '0 :
                    (rep_kind == `KAY_WORK_PARTIAL) ? (rep_flags & ~PARTIAL_FLAGS) == '0 :
                    rep_flags == '0))
  else $error("completion: flags %h with kind %0d", rep_flags, rep_kind);

  // Only a second-tree partial names an uplink, and only an abort ranks
  a_rep_link :
  assert property (rep_valid && rep_kind != `KAY_WORK_PARTIAL |-> !rep_link && rep_link_gen == '0)
  else $error("completion: uplink %0d generation %0d with kind %0d", rep_link, rep_link_gen,
              rep_kind);

  a_rep_ranks :
  assert property (rep_valid && rep_kind != `KAY_WORK_ABORT |-> rep_ranks == '0)
  else $error("completion: ranks %h with kind %0d", rep_ranks, rep_kind);

  // A timeout request waits only while its slot may still time out
  a_want_force :
  assert property (1'b1 |-> (want_reg & ~force_reg & full_reg) == '0)
  else $error("completion: timeout request kept for a full slot");

  // ==========================================================================
  // Shadow of each allocation
  // ==========================================================================

  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] full;
  logic [SLOTS-1:0] aborted;
  logic [SLOTS-1:0] replicated;
  logic [SLOTS-1:0] outstanding;
  logic [SLOTS-1:0] resulted;
  logic [SLOTS-1:0] closed;
  logic [SLOTS-1:0] freed;
  logic [SLOTS-1:0] ranged;
  logic [`KAY_ALLOC_W-1:0] number[SLOTS];
  int lanes[SLOTS];

  // Requests of each slot at the replicator. The last request is reported
  // by a copied_seq equal to its rep_seq. A voided partial passed by a later
  // request may still be reported alone with its own seq, until the later
  // request's report.
  logic [SLOTS-1:0] passed;
  logic [SLOTS-1:0] last_partial;
  logic [SLOTS-1:0] last_seq;

  // Partial voided by the parent's result, cleared with the allocation that
  // the unit registers a cycle late
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] voided;
  logic [SLOTS-1:0] void_now;
  logic alloc_late_valid;
  logic [`KAY_SLOT_W-1:0] alloc_late_slot;

  // Acknowledgements carry no payload and take no lane
  wire accepted = dec_valid && dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode != `KAY_OP_ACK;
  wire parent_result = dec_valid && dec_outcome == `KAY_RSN_ACCEPTED &&
      dec_opcode == `KAY_OP_RESULT;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      void_now[s] = parent_result && dec_slot == s && live[s] && number[s] == dec_alloc &&
          waiting[s];
    end
  end

  function automatic int retired_here(input int s);
    int total = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (retire_valid[p] && retire_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W] == s) total++;
    end
    return total;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      full <= '0;
      aborted <= '0;
      replicated <= '0;
      outstanding <= '0;
      resulted <= '0;
      closed <= '0;
      freed <= '0;
      ranged <= '0;
      passed <= '0;
      last_partial <= '0;
      last_seq <= '0;
      waiting <= '0;
      voided <= '0;
      alloc_late_valid <= 1'b0;
      for (int s = 0; s < SLOTS; s++) lanes[s] <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        automatic int count = (alloc_valid && alloc_slot == s) ? 0 : lanes[s];
        if (accepted && dec_slot == s) count++;
        count -= retired_here(s);
        lanes[s] <= count;
      end
      if (alloc_valid) begin
        live[alloc_slot] <= 1'b1;
        full[alloc_slot] <= full_valid;
        aborted[alloc_slot] <= 1'b0;
        replicated[alloc_slot] <= 1'b0;
        freed[alloc_slot] <= 1'b0;
        resulted[alloc_slot] <= 1'b0;
        closed[alloc_slot] <= 1'b0;
        ranged[alloc_slot] <= 1'b0;
        number[alloc_slot] <= alloc_alloc;
      end else if (full_valid) begin
        full[full_slot] <= 1'b1;
      end
      if (abort_valid) aborted[abort_slot] <= 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        automatic int s = row_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W];
        if (row_valid[p] && row_range[p] && s < SLOTS && !(alloc_valid && alloc_slot == s) &&
            row_alloc[p*`KAY_ALLOC_W+:`KAY_ALLOC_W] == number[s])
          ranged[s] <= 1'b1;
      end
      if (rep_valid && rep_ready) replicated[rep_slot] <= 1'b1;
      if (free_valid && free_ready) freed[free_slot] <= 1'b1;
      if (rep_valid && rep_ready && rep_kind == `KAY_WORK_RESULT) resulted[rep_slot] <= 1'b1;
      if (rep_valid && rep_ready && rep_kind == `KAY_WORK_ABORT) closed[rep_slot] <= 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        automatic bit reported = copied_valid && copied_slot == s;
        automatic bit last_reported = reported && copied_seq == last_seq[s];
        if (rep_valid && rep_ready && rep_slot == s) begin
          outstanding[s] <= 1'b1;
          passed[s] <= outstanding[s] && !last_reported;
          last_partial[s] <= rep_kind == `KAY_WORK_PARTIAL;
          last_seq[s] <= rep_seq;
        end else if (reported) begin
          outstanding[s] <= outstanding[s] && !last_reported;
          passed[s] <= 1'b0;
        end
      end

      if (phase_valid && phase_state == `KAY_PHASE_WAITING && phase_alloc == number[phase_slot])
        waiting[phase_slot] <= 1'b1;
      if (abort_valid && abort_alloc == number[abort_slot]) waiting[abort_slot] <= 1'b0;
      if (parent_result && dec_slot < SLOTS) waiting[dec_slot] <= 1'b0;
      if (alloc_valid) waiting[alloc_slot] <= 1'b0;

      alloc_late_valid <= alloc_valid;
      alloc_late_slot  <= alloc_slot;
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_late_valid && alloc_late_slot == s) voided[s] <= 1'b0;
        else if (void_now[s]) voided[s] <= 1'b1;
      end
    end
  end

  // Lookups into the shadow, taken before the clock edge
  logic [PORTS-1:0] retire_counted;
  logic accept_current;
  logic abort_current;
  logic rep_current;
  logic rep_passes;
  logic rep_drained;
  logic free_current;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      automatic int s = retire_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W];
      retire_counted[p] = (s < SLOTS) && (lanes[s] >= retired_here(s));
    end
    accept_current = (dec_slot < SLOTS) && live[dec_slot] && (number[dec_slot] == dec_alloc);
    abort_current = (abort_slot < SLOTS) && live[abort_slot] &&
                    (number[abort_slot] == abort_alloc) && !aborted[abort_slot];
    rep_current = (rep_slot < SLOTS) && live[rep_slot] && (number[rep_slot] == rep_alloc) &&
                  !freed[rep_slot] && !closed[rep_slot] &&
                  (!resulted[rep_slot] || rep_kind == `KAY_WORK_REPLAY);
    rep_passes = (rep_slot < SLOTS) && outstanding[rep_slot] && last_partial[rep_slot] &&
                 partial_void[rep_slot] && rep_kind != `KAY_WORK_PARTIAL;
    free_current = (free_slot < SLOTS) && live[free_slot] && (number[free_slot] == free_alloc) &&
                   replicated[free_slot] && !outstanding[free_slot] && !passed[free_slot] &&
                   !freed[free_slot];
    rep_drained = (rep_slot < SLOTS) && (lanes[rep_slot] == 0);
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_retire_counted :
    assert property (retire_valid[p] |-> retire_counted[p])
    else $error("completion: lane %0d retired more packets than were accepted", p);

    a_row_live :
    assert property (row_valid[p] |-> live[row_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]])
    else $error("completion: row event for a slot never allocated");
  end

  a_alloc_freed :
  assert property (alloc_valid |-> !live[alloc_slot] || freed[alloc_slot])
  else $error("completion: slot %0d allocated again before its free", alloc_slot);

  a_accept_live :
  assert property (accepted |-> alloc_valid || accept_current)
  else $error("completion: accept for slot %0d of an old allocation", dec_slot);

  a_abort_live :
  assert property (abort_valid |-> abort_current)
  else $error("completion: abort of slot %0d not live", abort_slot);

  // One result or abort per allocation, only replays after the result and
  // nothing after the free
  a_rep_live :
  assert property (rep_valid |-> rep_current)
  else $error("completion: slot %0d replicated after its result, abort or free, or not live",
              rep_slot);

  // One request of a slot at the replicator at a time, except that a result
  // or abort may pass a voided partial
  a_rep_once :
  assert property (rep_valid && rep_slot < SLOTS && outstanding[rep_slot] |-> rep_passes)
  else $error("completion: slot %0d replicated while the copies of a request are taken", rep_slot);

  a_rep_seq :
  assert property (rep_valid && rep_slot < SLOTS |-> rep_seq != last_seq[rep_slot])
  else $error("completion: slot %0d request with the sequence bit of the one before", rep_slot);

  // A report covers the slot's last request, or a passed partial alone
  a_copied_owed :
  assert property (copied_valid |-> copied_slot < SLOTS &&
                   ((outstanding[copied_slot] && copied_seq == last_seq[copied_slot]) ||
                    (passed[copied_slot] && copied_seq != last_seq[copied_slot])))
  else $error("completion: copies of slot %0d reported with seq %0d, none owed", copied_slot,
              copied_seq);

  // partial_void rises only in the cycle after an accepted result that hits
  // the slot in waiting, and falls only with the next allocation
  a_void_rise :
  assert property ((partial_void & ~voided) == '0)
  else $error("completion: partial_void %h without an accepted result in waiting", partial_void);

  a_void_kept :
  assert property ((voided & ~partial_void) == '0)
  else $error("completion: partial_void %h, expected %h", partial_void, voided);

  // No partial is picked for a slot with partial_void set. One picked in the
  // cycle of the result's decision still reaches the replicator.
  for (genvar s = 0; s < SLOTS; s++) begin : g_void
    a_void_no_partial :
    assert property (picked[s] && slot_kind[s*`KAY_WORK_W+:`KAY_WORK_W] == `KAY_WORK_PARTIAL |->
                     !partial_void[s])
    else $error("completion: partial of slot %0d picked after the parent's result", s);
  end

  // A free follows the copies of the slot's last request, once
  a_free_once :
  assert property (free_valid && free_ready |-> free_current)
  else $error("completion: slot %0d freed twice, before its copies, or not live", free_slot);

  // Copies still owed by a voided partial hold back the free, and only a
  // voided partial owes them
  a_free_owed :
  assert property (free_valid |-> free_slot < SLOTS && !partial_owed[free_slot])
  else $error("completion: free of slot %0d requested while its voided partial owes copies",
              free_slot);

  a_owed_void :
  assert property ((partial_owed & ~partial_void) == '0)
  else $error("completion: partial_owed %h for slots without partial_void %h", partial_owed,
              partial_void);

  a_free_completed :
  assert property (free_valid && free_ready |-> free_completed == !aborted[free_slot])
  else $error("completion: slot %0d freed with completed %0d", free_slot, free_completed);

  a_rep_result :
  assert property (rep_valid && rep_kind == `KAY_WORK_RESULT |-> full[rep_slot] &&
                   !aborted[rep_slot])
  else $error("completion: slot %0d completed without its last member", rep_slot);

  a_rep_abort :
  assert property (rep_valid && rep_kind == `KAY_WORK_ABORT |-> aborted[rep_slot] && rep_drained)
  else $error("completion: slot %0d aborted with packets in the lanes", rep_slot);

  // Every request with data carries the range of each row event of its
  // allocation, the own sum's and the parent's result's alike
  a_rep_range :
  assert property (rep_valid && rep_kind inside {`KAY_WORK_RESULT, `KAY_WORK_PARTIAL,
                   `KAY_WORK_REPLAY} |-> rep_flags[`KAY_FLAG_RANGE] == ranged[rep_slot])
  else $error("completion: slot %0d request with range %0d, rows reported %0d", rep_slot,
              rep_flags[`KAY_FLAG_RANGE], ranged[rep_slot]);

  a_abreq_live :
  assert property (abreq_valid |-> live[abreq_slot])
  else $error("completion: abort request for a slot never allocated");

  a_force_full :
  assert property (abreq_valid && abreq_force |-> full[abreq_slot])
  else $error("completion: forced abort of slot %0d before its last member", abreq_slot);

  // ==========================================================================
  // Local aborts against the parent's result
  // ==========================================================================
  // The tracker drops a local abort that finds the parent's result accepted,
  // so the unit never sees an abort of a holding slot, and a slot that took
  // the result never ends its allocation with an abort.

  localparam logic [1:0] PH_HOLDING = 2'd2;

  logic [SLOTS-1:0] result_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_taken <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_valid && alloc_slot == s) result_taken[s] <= 1'b0;
        else if (void_now[s]) result_taken[s] <= 1'b1;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_held
    a_abort_holding :
    assert property (in_abort_valid_reg && in_abort_slot_reg == s &&
                     in_abort_alloc_reg == slot_alloc[s*`KAY_ALLOC_W+:`KAY_ALLOC_W] |->
                     tree_phase[s*2+:2] != PH_HOLDING)
    else $error("completion: abort event for slot %0d in holding", s);

    a_result_not_aborted :
    assert property (event_taken[s] && ev_aborted[s] |-> !result_taken[s])
    else $error("completion: slot %0d sends an aborted event after taking the parent's result", s);
  end

  // ==========================================================================
  // Uplinks of second-tree groups
  // ==========================================================================
  // The parent timeout of each group comes from its allocations. A change of
  // a group's uplink is a toggle when tog_valid names it, a LINK otherwise.
  // A LOAD or LINK takes effect in the fifth cycle after link_valid.

  localparam int COMMAND_LATENCY = 5;

  localparam int GROUPS = 256;

  int cycles;
  logic [GROUPS-1:0] dual_group;
  logic [GROUPS-1:0] timed;
  int changed_at[GROUPS];
  int ptimeout_of[GROUPS];
  logic [GROUPS-1:0] link_previous;
  logic [2*GROUPS-1:0] gen_previous;
  logic [COMMAND_LATENCY-1:0] load_pipe;
  logic [`KAY_GROUP_W-1:0] load_group[COMMAND_LATENCY];
  wire loaded = load_pipe[COMMAND_LATENCY-1];
  wire [`KAY_GROUP_W-1:0] loaded_group = load_group[COMMAND_LATENCY-1];

  // Groups whose state changed this cycle, and whether each change was one
  // flip with one step of the generation, or a LOAD clear
  int changes;
  logic steps_ok;
  logic early;

  always_comb begin
    changes  = 0;
    steps_ok = 1'b1;
    for (int group = 0; group < GROUPS; group++) begin
      if (link_current[group] != link_previous[group] ||
          link_gen[2*group+:2] != gen_previous[2*group+:2]) begin
        changes++;
        if (!((link_current[group] != link_previous[group] &&
               link_gen[2*group+:2] == gen_previous[2*group+:2] + 2'd1) ||
              (loaded && loaded_group == group && !link_current[group] &&
               link_gen[2*group+:2] == 2'd0)))
          steps_ok = 1'b0;
      end
    end
    early = tog_valid && timed[tog_group] && (cycles - changed_at[tog_group] < ptimeout_of[tog_group]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= 0;
      dual_group <= '0;
      timed <= '0;
      link_previous <= '0;
      gen_previous <= '0;
      load_pipe <= '0;
    end else begin
      load_pipe <= {load_pipe[COMMAND_LATENCY-2:0], link_valid && link_load};
      load_group[0] <= link_group;
      for (int stage = 1; stage < COMMAND_LATENCY; stage++) load_group[stage] <= load_group[stage-1];

      cycles <= cycles + 1;
      link_previous <= link_current;
      gen_previous <= link_gen;
      if (alloc_valid && alloc_parent2_en && alloc_role != `KAY_ROLE_ROOT) begin
        dual_group[alloc_group] <= 1'b1;
        ptimeout_of[alloc_group] <= int'(alloc_ptimeout);
      end
      for (int group = 0; group < GROUPS; group++) begin
        if (link_current[group] != link_previous[group]) begin
          timed[group] <= 1'b1;
          changed_at[group] <= cycles;
        end
      end
      if (loaded) timed[loaded_group] <= 1'b0;
    end
  end

  a_uplink_one_group :
  assert property (changes <= 1 && steps_ok)
  else $error("completion: %0d groups changed uplink at once, or a generation skipped", changes);

  a_toggle_flips :
  assert property (tog_valid |-> link_current[tog_group] != link_previous[tog_group] &&
                   dual_group[tog_group])
  else $error("completion: toggle of group %0d without a change of its uplink", tog_group);

  // Never twice within the hold-off, however many events a burst brings
  a_toggle_holdoff :
  assert property (!early)
  else $error("completion: group %0d toggled %0d cycles after its last change, timeout %0d",
              tog_group, cycles - changed_at[tog_group], ptimeout_of[tog_group]);

endmodule

bind kay_completion kay_completion_checker #(
    .PORTS(PORTS),
    .LANES(LANES),
    .SLOTS(SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_completion_checker (
    .want_reg (u_local.want_reg),
    .force_reg(u_local.force_reg),
    .full_reg (u_local.full_reg),
    .*
);
