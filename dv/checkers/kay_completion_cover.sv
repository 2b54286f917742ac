// ============================================================================
// kay_completion_cover.sv
// Cover points of slot phases, tree timers and uplinks
// ============================================================================

`include "kay_defs.vh"

module kay_completion_cover #(
    parameter int SLOTS = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     alloc_valid,
    input logic                     rep_valid,
    input logic                     rep_ready,
    input logic [  `KAY_SLOT_W-1:0] rep_slot,
    input logic [  `KAY_WORK_W-1:0] rep_kind,
    input logic [              7:0] rep_flags,
    input logic                     phase_valid,
    input logic [              1:0] phase_state,
    input logic                     dec_valid,
    input logic [`KAY_REASON_W-1:0] dec_outcome,
    input logic [              3:0] dec_opcode,
    input logic                     dec_replay,
    input logic                     nack_busy,
    input logic                     nack_abort,
    input logic                     nack_drain,
    input logic                     expire_valid,
    input logic [  `KAY_SLOT_W-1:0] expire_slot,
    input logic [        SLOTS-1:0] watch,
    input logic                     in_full_valid_reg,
    input logic [  `KAY_SLOT_W-1:0] in_full_slot_reg,
    input logic                     in_dec_held_reg,
    input logic [        SLOTS-1:0] dec_hit,
    input logic [        SLOTS-1:0] dual_reg,
    input logic [        SLOTS-1:0] link_ask,
    input logic                     expire_link,
    input logic                     expire_bound,
    input logic [        SLOTS-1:0] link_watch,
    input logic [        SLOTS-1:0] bound_watch,
    input logic                     toggle,
    input logic                     held_off,
    input logic                     link_set,
    input logic                     link_load,
    input logic [  `KAY_SLOT_W-1:0] decided_slot,
    input logic [        SLOTS-1:0] partial_void,
    input logic [        SLOTS-1:0] picked,
    input logic [        SLOTS-1:0] outstanding,
    input logic [        SLOTS-1:0] tree_error,
    input logic [        SLOTS-1:0] slot_seq,
    input logic                     copied_valid,
    input logic [  `KAY_SLOT_W-1:0] copied_slot,
    input logic                     copied_seq,
    input logic [        SLOTS-1:0] partial_owed,
    input logic [        SLOTS-1:0] free_wanted
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Slot phases
  // ==========================================================================

  c_phase_open :
  cover property (alloc_valid);

  c_phase_waiting :
  cover property (phase_valid && phase_state == `KAY_PHASE_WAITING);

  c_phase_holding :
  cover property (dec_valid && dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode == `KAY_OP_RESULT);

  c_phase_retained :
  cover property (phase_valid && phase_state == `KAY_PHASE_RETAINED);

  // ==========================================================================
  // Range flag of requests with data
  // ==========================================================================

  wire rep_range = rep_valid && rep_ready && rep_flags[`KAY_FLAG_RANGE];

  c_range_result :
  cover property (rep_range && rep_kind == `KAY_WORK_RESULT);

  c_range_replay :
  cover property (rep_range && rep_kind == `KAY_WORK_REPLAY);

  c_range_partial :
  cover property (rep_range && rep_kind == `KAY_WORK_PARTIAL);

  // ==========================================================================
  // Partials voided by the parent's result
  // ==========================================================================

  logic [SLOTS-1:0] void_previous;

  always_ff @(posedge clk) void_previous <= partial_void;

  wire [SLOTS-1:0] void_rose = partial_void & ~void_previous;

  // The result meets a partial still at the replicator
  c_void_outstanding :
  cover property ((void_rose & outstanding) != '0);

  // The result meets a slot whose local abort is asked
  c_void_tree_error :
  cover property ((void_rose & tree_error) != '0);

  // The next request is picked before the partial's copies are reported
  c_void_passed :
  cover property ((picked & outstanding & partial_void) != '0);

  // A report of the voided partial alone, after the next pick
  c_void_alone :
  cover property (copied_valid && outstanding[copied_slot] && copied_seq != slot_seq[copied_slot]);

  // A replay handed while the voided partial still owes copies
  c_owed_replay :
  cover property (rep_valid && rep_ready && rep_kind == `KAY_WORK_REPLAY && partial_owed[rep_slot]);

  // A free held back by the owed copies
  c_owed_free :
  cover property ((free_wanted & partial_owed) != '0);

  // ==========================================================================
  // Parent messages and timers
  // ==========================================================================

  c_parent_busy_applied :
  cover property (nack_busy);

  c_parent_abort_applied :
  cover property (nack_abort);

  c_parent_drain_applied :
  cover property (nack_drain);

  c_replay_due :
  cover property (dec_replay);

  // The scanner reaches an open slot in the cycle its last member arrives
  c_timeout_at_last_member :
  cover property (expire_valid && watch[expire_slot] && in_full_valid_reg &&
                  in_full_slot_reg == expire_slot);

  // ==========================================================================
  // Second tree
  // ==========================================================================

  // Cause of each slot's last link decision
  logic [SLOTS-1:0] asked_by_abort;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (link_ask[slot]) asked_by_abort[slot] <= nack_abort && dec_hit[slot];
    end
  end

  c_toggle_timeout :
  cover property (toggle && !asked_by_abort[decided_slot]);

  c_toggle_abort :
  cover property (toggle && asked_by_abort[decided_slot]);

  c_toggle_held_off :
  cover property (held_off);

  c_abort_held :
  cover property (nack_abort && in_dec_held_reg && |(dec_hit & dual_reg));

  c_busy_second_tree :
  cover property (nack_busy && |(dec_hit & dual_reg));

  c_resend_uncounted :
  cover property (expire_link && link_watch[expire_slot]);

  c_time_bound :
  cover property (expire_bound && bound_watch[expire_slot]);

  c_link_command :
  cover property (link_set);

  c_link_load :
  cover property (link_load);

endmodule

bind kay_completion kay_completion_cover #(
    .SLOTS(SLOTS)
) u_completion_cover (
    .*,
    .dec_replay(u_tree.dec_replay),
    .nack_busy (u_tree.nack_busy),
    .nack_abort(u_tree.nack_abort),
    .nack_drain(u_tree.nack_drain),
    .dual_reg(u_tree.dual_reg),
    .toggle(u_link.toggle),
    .held_off(u_link.s3_live && !u_link.s3_cmd_reg && u_link.matched && u_link.hold),
    .link_set(u_link.link_set),
    .link_load(u_link.load),
    .decided_slot(u_link.s3_slot_reg),
    .free_wanted(u_local.free_want_reg)
);
