// ============================================================================
// kay_tracker_decide.v
// Tracker decision stage, state commit and event outputs
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_tracker_decide #(
    parameter MAX_MEMBERS = 64
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Event
    input  wire                      ev_valid,
    input  wire [               1:0] ev_kind,
    input  wire [   `KAY_PORT_W-1:0] ev_port,
    input  wire [               3:0] ev_opcode,
    input  wire [  `KAY_GROUP_W-1:0] ev_group,
    input  wire [  `KAY_CHUNK_W-1:0] ev_chunk,
    input  wire [   `KAY_RANK_W-1:0] ev_rank,
    input  wire [  `KAY_COUNT_W-1:0] ev_count,
    input  wire [    `KAY_GEN_W-1:0] ev_generation,
    input  wire [   MAX_MEMBERS-1:0] ev_members,
    input  wire [  `KAY_QUOTA_W-1:0] ev_quota,
    input  wire [`KAY_TIMEOUT_W-1:0] ev_timeout,
    input  wire [    `KAY_FMT_W-1:0] ev_out_fmt,
    input  wire [  `KAY_SCALE_W-1:0] ev_out_scale,
    input  wire                      ev_sat_policy,
    input  wire                      ev_credited,
    input  wire [   `KAY_SLOT_W-1:0] ev_slot,
    input  wire [  `KAY_ALLOC_W-1:0] ev_alloc,
    input  wire                      ev_force,
    input  wire                      ev_completed,
    input  wire                      ev_ctl_op,
    input  wire [               1:0] ev_role,
    input  wire                      ev_tree,
    input  wire                      ev_child,
    input  wire                      ev_exact,
    input  wire [ `KAY_REASON_W-1:0] ev_fault,
    // Slot view
    input  wire                      slot_hit,
    input  wire [   `KAY_SLOT_W-1:0] slot_hit_slot,
    input  wire                      slot_in_use,
    input  wire [               2:0] slot_state,
    input  wire [  `KAY_ALLOC_W-1:0] slot_alloc,
    input  wire [  `KAY_COUNT_W-1:0] slot_count,
    input  wire [   MAX_MEMBERS-1:0] slot_bitmap,
    input  wire                      slot_first_valid,
    input  wire [   `KAY_SLOT_W-1:0] slot_first_slot,
    input  wire [  `KAY_ALLOC_W-1:0] slot_first_alloc,
    input  wire                      slot_second_valid,
    input  wire [   `KAY_SLOT_W-1:0] slot_second_slot,
    input  wire [  `KAY_ALLOC_W-1:0] slot_second_alloc,
    input  wire                      slot_pair,
    input  wire                      slot_half_first_valid,
    input  wire [   `KAY_SLOT_W-1:0] slot_half_first_slot,
    input  wire [  `KAY_ALLOC_W-1:0] slot_half_first_alloc,
    input  wire                      slot_half_second_valid,
    input  wire [   `KAY_SLOT_W-1:0] slot_half_second_slot,
    input  wire [  `KAY_ALLOC_W-1:0] slot_half_second_alloc,
    input  wire                      slot_pair_first_valid,
    input  wire [   `KAY_SLOT_W-1:0] slot_pair_first_slot,
    input  wire [  `KAY_ALLOC_W-1:0] slot_pair_first_alloc,
    input  wire                      slot_pair_second_valid,
    input  wire [   `KAY_SLOT_W-1:0] slot_pair_second_slot,
    input  wire [  `KAY_ALLOC_W-1:0] slot_pair_second_alloc,
    input  wire                      last_partner_in_use,
    input  wire [  `KAY_ALLOC_W-1:0] last_partner_alloc,
    // Group view
    input  wire [               1:0] group_status,
    input  wire [    `KAY_GEN_W-1:0] group_generation,
    input  wire [  `KAY_CHUNK_W-1:0] group_base,
    input  wire [   `KAY_WINDOW-1:0] group_done,
    input  wire [`KAY_MEMBERS_W-1:0] group_slots,
    input  wire [  `KAY_CHUNK_W-1:0] group_offset,
    // Slot commit
    output wire                      slot_wr_en,
    output wire [   `KAY_SLOT_W-1:0] slot_wr_slot,
    output wire                      slot_wr_pair,
    output wire                      slot_wr_cam_valid,
    output wire                      slot_wr_in_use,
    output wire [               2:0] slot_wr_state,
    output wire [  `KAY_ALLOC_W-1:0] slot_wr_alloc,
    output wire [  `KAY_GROUP_W-1:0] slot_wr_group,
    output wire [  `KAY_CHUNK_W-1:0] slot_wr_chunk,
    output wire [  `KAY_COUNT_W-1:0] slot_wr_count,
    output wire [   MAX_MEMBERS-1:0] slot_wr_bitmap,
    // Group commit
    output wire                      group_wr_en,
    output wire [  `KAY_GROUP_W-1:0] group_wr_group,
    output wire [               1:0] group_wr_status,
    output wire [    `KAY_GEN_W-1:0] group_wr_generation,
    output wire [  `KAY_CHUNK_W-1:0] group_wr_base,
    output wire [   `KAY_WINDOW-1:0] group_wr_done,
    output wire [`KAY_MEMBERS_W-1:0] group_wr_slots,
    // Previous commit, for the earlier stages
    output wire                      last_slot_write,
    output wire [   `KAY_SLOT_W-1:0] last_slot_index,
    output wire                      last_slot_cam_valid,
    output wire [  `KAY_GROUP_W-1:0] last_slot_group,
    output wire [  `KAY_CHUNK_W-1:0] last_slot_chunk,
    output wire                      last_group_write,
    output wire [  `KAY_GROUP_W-1:0] last_group_index,
    output wire [    `KAY_GEN_W-1:0] last_group_generation,
    output wire [  `KAY_CHUNK_W-1:0] last_group_base,
    output wire [   `KAY_WINDOW-1:0] last_group_done,
    output wire [`KAY_MEMBERS_W-1:0] last_group_slots,
    // Control results
    output wire                      ctl_done_valid,
    output wire [  `KAY_GROUP_W-1:0] ctl_done_group,
    output wire                      freed_valid,
    output wire [  `KAY_GROUP_W-1:0] freed_group,
    // Decision
    output wire                      dec_valid,
    output wire [   `KAY_PORT_W-1:0] dec_port,
    output wire [ `KAY_REASON_W-1:0] dec_outcome,
    output wire [   `KAY_SLOT_W-1:0] dec_slot,
    output wire [  `KAY_ALLOC_W-1:0] dec_alloc,
    output wire [  `KAY_GROUP_W-1:0] dec_group,
    output wire [  `KAY_CHUNK_W-1:0] dec_chunk,
    output wire [   `KAY_RANK_W-1:0] dec_rank,
    output wire                      dec_credited,
    output wire                      dec_fault,
    // Allocation
    output wire                      alloc_valid,
    output wire [   `KAY_SLOT_W-1:0] alloc_slot,
    output wire [  `KAY_ALLOC_W-1:0] alloc_alloc,
    output wire [  `KAY_GROUP_W-1:0] alloc_group,
    output wire [  `KAY_CHUNK_W-1:0] alloc_chunk,
    output wire [  `KAY_COUNT_W-1:0] alloc_count,
    output wire [`KAY_TIMEOUT_W-1:0] alloc_timeout,
    output wire [    `KAY_FMT_W-1:0] alloc_out_fmt,
    output wire [  `KAY_SCALE_W-1:0] alloc_out_scale,
    output wire                      alloc_sat_policy,
    // Last member
    output wire                      full_valid,
    output wire [   `KAY_SLOT_W-1:0] full_slot,
    output wire [  `KAY_ALLOC_W-1:0] full_alloc,
    // Abort
    output wire                      abort_valid,
    output wire [   `KAY_SLOT_W-1:0] abort_slot,
    output wire [  `KAY_ALLOC_W-1:0] abort_alloc,
    output wire [   MAX_MEMBERS-1:0] abort_ranks,
    // Decision stage view for the port bits
    output wire                      s3_known,
    output wire [ `KAY_REASON_W-1:0] s3_outcome
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam COUNT_W = `KAY_COUNT_W;
  localparam GEN_W = `KAY_GEN_W;
  localparam WINDOW = `KAY_WINDOW;
  localparam WINDOW_W = 6;
  localparam SLOTS_W = `KAY_MEMBERS_W;
  localparam REASON_W = `KAY_REASON_W;

  // Event kinds
  localparam [1:0] EV_DESC = 2'd0;
  localparam [1:0] EV_CTL = 2'd1;
  localparam [1:0] EV_ABORT = 2'd2;
  localparam [1:0] EV_FREE = 2'd3;

  // Slot states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] SLOT_ACCEPTING = 3'd0;
  localparam [STATE_W-1:0] SLOT_FULL = 3'd1;
  localparam [STATE_W-1:0] SLOT_ABORTING = 3'd2;
  localparam [STATE_W-1:0] SLOT_WAITING = 3'd3;
  localparam [STATE_W-1:0] SLOT_HOLDING = 3'd4;
  localparam [STATE_W-1:0] SLOT_RETAINED = 3'd5;

  localparam [SLOTS_W-1:0] SLOTS_ONE = 1;
  localparam [SLOTS_W-1:0] SLOTS_TWO = 2;
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam [ALLOC_W-1:0] ALLOC_ONE = 1;
  localparam [WINDOW-1:0] WINDOW_ONES = {WINDOW{1'b1}};

  integer k;

  wire is_desc = ev_valid && (ev_kind == EV_DESC);
  wire is_ctl = ev_valid && (ev_kind == EV_CTL);
  wire is_abort = ev_valid && (ev_kind == EV_ABORT);
  wire is_free = ev_valid && (ev_kind == EV_FREE);

  // ==========================================================================
  // Bypass of the previous commit
  // ==========================================================================

  reg last_slot_write_reg;
  reg [SLOT_W-1:0] last_slot_index_reg;
  reg last_slot_cam_valid_reg;
  reg last_slot_in_use_reg;
  reg last_slot_pair_reg;
  reg [STATE_W-1:0] last_slot_state_reg;
  reg [ALLOC_W-1:0] last_slot_alloc_reg;
  reg [GROUP_W-1:0] last_slot_group_reg;
  reg [CHUNK_W-1:0] last_slot_chunk_reg;
  reg [COUNT_W-1:0] last_slot_count_reg;
  reg [MAX_MEMBERS-1:0] last_slot_bitmap_reg;
  reg last_group_write_reg;
  reg [GROUP_W-1:0] last_group_index_reg;
  reg [1:0] last_group_status_reg;
  reg [GEN_W-1:0] last_group_generation_reg;
  reg [CHUNK_W-1:0] last_group_base_reg;
  reg [WINDOW-1:0] last_group_done_reg;
  reg [SLOTS_W-1:0] last_group_slots_reg;

  // Slot: a descriptor takes the previous record when it now holds the key,
  // and loses its hit when the previous commit took the key away
  wire last_holds_key = last_slot_write_reg && last_slot_cam_valid_reg &&
                        (last_slot_group_reg == ev_group) && (last_slot_chunk_reg == ev_chunk);
  wire last_on_hit = last_slot_write_reg && (last_slot_index_reg == slot_hit_slot);
  wire last_on_event_slot = last_slot_write_reg && (last_slot_index_reg == ev_slot);

  wire hit = last_holds_key || (slot_hit && !last_on_hit);
  wire [SLOT_W-1:0] hit_slot = last_holds_key ? last_slot_index_reg : slot_hit_slot;
  wire take_last_slot = (ev_kind == EV_DESC) ? last_holds_key : last_on_event_slot;

  wire cur_in_use = take_last_slot ? last_slot_in_use_reg : slot_in_use;
  wire [STATE_W-1:0] cur_state = take_last_slot ? last_slot_state_reg : slot_state;
  wire [ALLOC_W-1:0] cur_alloc = take_last_slot ? last_slot_alloc_reg : slot_alloc;
  wire [COUNT_W-1:0] cur_count = take_last_slot ? last_slot_count_reg : slot_count;
  wire [MAX_MEMBERS-1:0] cur_bitmap = take_last_slot ? last_slot_bitmap_reg : slot_bitmap;
  wire cur_pair = take_last_slot ? last_slot_pair_reg : slot_pair;

  // Group
  wire take_last_group = last_group_write_reg && (last_group_index_reg == ev_group);
  wire [1:0] cur_status = take_last_group ? last_group_status_reg : group_status;
  wire [GEN_W-1:0] cur_generation = take_last_group ? last_group_generation_reg : group_generation;
  wire [CHUNK_W-1:0] cur_base = take_last_group ? last_group_base_reg : group_base;
  wire [WINDOW-1:0] cur_done = take_last_group ? last_group_done_reg : group_done;
  wire [SLOTS_W-1:0] cur_slots = take_last_group ? last_group_slots_reg : group_slots;
  wire [CHUNK_W-1:0] last_offset = ev_chunk - last_group_base_reg;
  wire [CHUNK_W-1:0] cur_offset = take_last_group ? last_offset : group_offset;

  // ==========================================================================
  // Free slot and pair candidates after the previous commit
  // ==========================================================================
  // The previous commit took or gave back one slot, or both slots of a pair,
  // so at most one candidate of each kind is lost to it. The slot it gave
  // back, or the partner of the slot it touched, is the candidate it may
  // have made. The partner's state after that commit is read from the slot
  // flops.

  // A slot that the previous commit took, alone or with its whole pair
  function taken_by_last;
    input [SLOT_W-1:0] slot;
    input [SLOT_W-1:0] index;
    input whole_pair;
    taken_by_last = (index[SLOT_W-1:1] == slot[SLOT_W-1:1]) && (whole_pair || (index[0] == slot[0]));
  endfunction

  wire last_took_slot = last_slot_write_reg && last_slot_in_use_reg;
  wire last_gave_slot = last_slot_write_reg && !last_slot_in_use_reg;
  wire [SLOT_W-1:0] last_partner = last_slot_index_reg ^ SLOT_ONE;
  wire [SLOT_W-1:0] last_even = last_slot_index_reg & ~SLOT_ONE;

  // Any free slot
  wire first_open = slot_first_valid && !(last_took_slot && taken_by_last(
      slot_first_slot, last_slot_index_reg, last_slot_pair_reg
  ));
  wire second_open = slot_second_valid && !(last_took_slot && taken_by_last(
      slot_second_slot, last_slot_index_reg, last_slot_pair_reg
  ));
  wire single_open = first_open || second_open || last_gave_slot;

  // A free slot whose partner is in use. A half-used candidate is lost when
  // it is taken or its partner is given back, and the previous commit leaves
  // one when it takes a slot of a free pair or gives back a slot whose
  // partner is in use.
  wire half_first_open = slot_half_first_valid &&
                         !(last_took_slot && (last_slot_index_reg == slot_half_first_slot)) &&
                         !(last_gave_slot && (last_partner == slot_half_first_slot));
  wire half_second_open = slot_half_second_valid &&
                          !(last_took_slot && (last_slot_index_reg == slot_half_second_slot)) &&
                          !(last_gave_slot && (last_partner == slot_half_second_slot));
  wire half_after_take = last_took_slot && !last_partner_in_use;
  wire half_after_give = last_gave_slot && last_partner_in_use;

  reg [SLOT_W-1:0] single_slot;
  reg [ALLOC_W-1:0] single_alloc;

  always @* begin
    if (half_first_open) begin
      single_slot  = slot_half_first_slot;
      single_alloc = slot_half_first_alloc;
    end else if (half_second_open) begin
      single_slot  = slot_half_second_slot;
      single_alloc = slot_half_second_alloc;
    end else if (half_after_take) begin
      single_slot  = last_partner;
      single_alloc = last_partner_alloc;
    end else if (half_after_give || !(first_open || second_open)) begin
      single_slot  = last_slot_index_reg;
      single_alloc = last_slot_alloc_reg;
    end else if (first_open) begin
      single_slot  = slot_first_slot;
      single_alloc = slot_first_alloc;
    end else begin
      single_slot  = slot_second_slot;
      single_alloc = slot_second_alloc;
    end
  end

  // A free pair, named by its even slot
  wire pair_first_open = slot_pair_first_valid && !(last_took_slot && taken_by_last(
      slot_pair_first_slot, last_slot_index_reg, 1'b1
  ));
  wire pair_second_open = slot_pair_second_valid && !(last_took_slot && taken_by_last(
      slot_pair_second_slot, last_slot_index_reg, 1'b1
  ));
  wire pair_after_give = last_gave_slot && !last_partner_in_use;
  wire pair_open = pair_first_open || pair_second_open || pair_after_give;
  wire [SLOT_W-1:0] pair_slot = pair_first_open ? slot_pair_first_slot :
                                pair_second_open ? slot_pair_second_slot : last_even;
  wire [ALLOC_W-1:0] given_even_alloc = last_slot_index_reg[0] ? last_partner_alloc :
                                                                 last_slot_alloc_reg;
  wire [ALLOC_W-1:0] pair_alloc = pair_first_open ? slot_pair_first_alloc :
                                  pair_second_open ? slot_pair_second_alloc : given_even_alloc;

  wire free_open = ev_exact ? pair_open : single_open;
  wire [SLOT_W-1:0] free_slot = ev_exact ? pair_slot : single_slot;
  wire [ALLOC_W-1:0] free_slot_alloc = ev_exact ? pair_alloc : single_alloc;

  // ==========================================================================
  // Descriptor decision
  // ==========================================================================

  reg [MAX_MEMBERS-1:0] rank_bit;
  reg [WINDOW-1:0] chunk_bit;

  always @* begin
    for (k = 0; k < MAX_MEMBERS; k = k + 1) begin
      rank_bit[k] = (ev_rank == k[`KAY_RANK_W-1:0]);
    end
    for (k = 0; k < WINDOW; k = k + 1) begin
      chunk_bit[k] = (ev_chunk[WINDOW_W-1:0] == k[WINDOW_W-1:0]);
    end
  end

  wire before_base = cur_offset[CHUNK_W-1];
  wire in_window = (cur_offset[CHUNK_W-1:WINDOW_W] == {(CHUNK_W - WINDOW_W) {1'b0}});
  wire chunk_done = |(cur_done & chunk_bit);
  // A result that misses is acknowledged again only for a finished chunk.
  // Any other miss gets no reply, so the parent keeps its retained slot and
  // replays it after the child's next partial.
  wire chunk_finished = before_base || (in_window && chunk_done);
  wire rank_seen = |(cur_bitmap & rank_bit);
  wire [MAX_MEMBERS-1:0] merged_bitmap = cur_bitmap | rank_bit;

  wire group_unknown = (cur_status == `KAY_GSTAT_FREE) || (ev_generation != cur_generation);
  wire group_draining = (cur_status == `KAY_GSTAT_DRAINING);
  // An exact chunk needs two slots of the quota
  wire [`KAY_QUOTA_W-1:0] quota_less_one = ev_quota - 1'b1;
  wire quota_one_reached = ({1'b0, cur_slots} >= {1'b0, ev_quota});
  wire quota_two_reached = (ev_quota < 2) || (cur_slots >= quota_less_one);
  wire quota_reached = ev_exact ? quota_two_reached : quota_one_reached;

  // A tree group's base chunk may take a slot beyond the quota
  wire at_base = (cur_offset == {CHUNK_W{1'b0}});
  wire quota_blocks = quota_reached && !(ev_tree && at_base);

  // Packets from the parent and acknowledgements. A root has no parent, so
  // results and NACKs sent to one stay protocol drops.
  wire has_parent = (ev_role != `KAY_ROLE_ROOT);
  wire is_result = (ev_opcode == `KAY_OP_RESULT);
  wire is_parent_nack = (ev_opcode == `KAY_OP_NACK_BUSY) || (ev_opcode == `KAY_OP_NACK_ABORT) ||
                        (ev_opcode == `KAY_OP_NACK_DRAIN);
  wire is_ack = (ev_opcode == `KAY_OP_ACK);
  wire hit_waiting = hit && (cur_state == SLOT_WAITING);
  wire hit_holding = hit && (cur_state == SLOT_HOLDING);
  wire hit_retained = hit && (cur_state == SLOT_RETAINED);

  // A contribution that the ingress dropped after a clean header is decided
  // with its drop reason and changes no slot or group state
  wire is_fault = (ev_fault != `KAY_RSN_ACCEPTED);

  reg [REASON_W-1:0] outcome;
  reg take_hit;
  reg take_alloc;
  reg take_result;

  always @* begin
    outcome     = `KAY_RSN_ACCEPTED;
    take_hit    = 1'b0;
    take_alloc  = 1'b0;
    take_result = 1'b0;
    if (is_fault) begin
      outcome = ev_fault;
    end else if (group_unknown) begin
      outcome = `KAY_RSN_UNKNOWN;
    end else if ((is_result || is_parent_nack) && !has_parent) begin
      outcome = `KAY_RSN_PROTOCOL;
    end else if (is_result && hit_waiting) begin
      take_result = 1'b1;
    end else if (is_result && (hit_holding || hit_retained || (!hit && chunk_finished))) begin
      outcome = `KAY_RSN_REACK;
    end else if (is_result) begin
      outcome = `KAY_RSN_PROTOCOL;
    end else if (is_parent_nack && hit_waiting) begin
      outcome = `KAY_RSN_PARENT_NACK;
    end else if (is_parent_nack) begin
      outcome = `KAY_RSN_LATE;
    end else if (is_ack && hit_retained) begin
      outcome = `KAY_RSN_ACCEPTED;
    end else if (is_ack) begin
      outcome = `KAY_RSN_LATE;
    end else if (ev_child && hit_retained) begin
      outcome = `KAY_RSN_REPLAY;
    end else if (chunk_finished) begin
      outcome = `KAY_RSN_LATE;
    end else if (hit && (cur_state != SLOT_ACCEPTING)) begin
      outcome = `KAY_RSN_LATE;
    end else if (hit && rank_seen) begin
      outcome = `KAY_RSN_DUPLICATE;
    end else if (hit && (ev_count != cur_count)) begin
      outcome = `KAY_RSN_LENGTH;
    end else if (hit) begin
      take_hit = 1'b1;
    end else if (group_draining) begin
      outcome = `KAY_RSN_DRAINING;
    end else if (quota_blocks || !free_open || !in_window) begin
      outcome = `KAY_RSN_BUSY;
    end else begin
      take_alloc = 1'b1;
    end
  end

  wire accept_hit = is_desc && take_hit;
  wire accept_alloc = is_desc && take_alloc;
  wire accept_result = is_desc && take_result;
  wire hit_full = (merged_bitmap == ev_members);
  wire alloc_full = (rank_bit == ev_members);
  wire [ALLOC_W-1:0] new_alloc = free_slot_alloc + ALLOC_ONE;

  // ==========================================================================
  // Internal requests
  // ==========================================================================

  // The reserved odd slot of a pair is never named for itself
  wire slot_current = cur_in_use && (cur_alloc == ev_alloc) && !(cur_pair && ev_slot[0]);
  wire free_apply = is_free && slot_current;
  // A forced abort (poison or a tree error) also takes a full or waiting
  // slot. A holding slot has taken the parent's result first and keeps it,
  // and the abort is dropped there without an event.
  wire force_state = (cur_state == SLOT_FULL) || (cur_state == SLOT_WAITING);
  wire abort_apply = is_abort && slot_current &&
                     ((cur_state == SLOT_ACCEPTING) || (ev_force && force_state));

  wire load_apply = is_ctl && (ev_ctl_op == `KAY_CTL_LOAD) && (cur_status == `KAY_GSTAT_FREE);
  wire teardown_apply = is_ctl && (ev_ctl_op == `KAY_CTL_TEARDOWN) &&
                        (cur_status == `KAY_GSTAT_ACTIVE);

  // Window after a completed free. The base advances to the first chunk at or
  // after it that is not done, and the bits it passes are cleared.
  wire [WINDOW-1:0] done_set = cur_done | ((ev_completed && in_window) ? chunk_bit : {WINDOW{1'b0}});
  wire [WINDOW_W-1:0] base_index = cur_base[WINDOW_W-1:0];
  wire [WINDOW-1:0] from_base = WINDOW_ONES << base_index;
  wire [WINDOW-1:0] open_bits = ~done_set;
  wire [WINDOW-1:0] open_above = open_bits & from_base;
  wire wrap_search = ~|open_above;
  wire [WINDOW-1:0] search = wrap_search ? open_bits : open_above;
  wire [WINDOW-1:0] search_first = search & (~search + {{(WINDOW - 1) {1'b0}}, 1'b1});
  wire window_all_done = ~|open_bits;

  reg [WINDOW_W-1:0] open_index;

  always @* begin
    open_index = {WINDOW_W{1'b0}};
    for (k = 0; k < WINDOW; k = k + 1) begin
      open_index = open_index | ({WINDOW_W{search_first[k]}} & k[WINDOW_W-1:0]);
    end
  end

  wire [WINDOW_W-1:0] advance_low = open_index - base_index;
  wire [WINDOW_W:0] advance = window_all_done ? 7'd64 : {1'b0, advance_low};
  wire [WINDOW-1:0] below_open = ~(WINDOW_ONES << open_index);
  wire [WINDOW-1:0] passed = window_all_done ? WINDOW_ONES :
                             wrap_search ? (from_base | below_open) : (from_base & below_open);
  wire [CHUNK_W-1:0] freed_base = cur_base + {{(CHUNK_W - WINDOW_W - 1) {1'b0}}, advance};
  wire [WINDOW-1:0] freed_done = done_set & ~passed;
  wire [SLOTS_W-1:0] freed_slots = cur_slots - (cur_pair ? SLOTS_TWO : SLOTS_ONE);
  wire group_empties = group_draining && (freed_slots == {SLOTS_W{1'b0}});

  // ==========================================================================
  // Commit
  // ==========================================================================

  reg s_wr_en;
  reg [SLOT_W-1:0] s_wr_slot;
  reg s_wr_pair;
  reg s_wr_cam_valid;
  reg s_wr_in_use;
  reg [STATE_W-1:0] s_wr_state;
  reg [ALLOC_W-1:0] s_wr_alloc;
  reg [COUNT_W-1:0] s_wr_count;
  reg [MAX_MEMBERS-1:0] s_wr_bitmap;

  always @* begin
    s_wr_en        = accept_hit || accept_alloc || accept_result || free_apply || abort_apply;
    s_wr_slot      = ev_slot;
    s_wr_pair      = cur_pair;
    s_wr_cam_valid = 1'b0;
    s_wr_in_use    = cur_in_use;
    s_wr_state     = cur_state;
    s_wr_alloc     = cur_alloc;
    s_wr_count     = cur_count;
    s_wr_bitmap    = cur_bitmap;
    if (accept_alloc) begin
      s_wr_slot      = free_slot;
      s_wr_pair      = ev_exact;
      s_wr_cam_valid = 1'b1;
      s_wr_in_use    = 1'b1;
      s_wr_state     = alloc_full ? SLOT_FULL : SLOT_ACCEPTING;
      s_wr_alloc     = new_alloc;
      s_wr_count     = ev_count;
      s_wr_bitmap    = rank_bit;
    end else if (accept_hit) begin
      s_wr_slot      = hit_slot;
      s_wr_cam_valid = 1'b1;
      s_wr_state     = hit_full ? SLOT_FULL : SLOT_ACCEPTING;
      s_wr_bitmap    = merged_bitmap;
    end else if (accept_result) begin
      s_wr_slot      = hit_slot;
      s_wr_cam_valid = 1'b1;
      s_wr_state     = SLOT_HOLDING;
    end else if (free_apply) begin
      s_wr_in_use = 1'b0;
    end else if (abort_apply) begin
      s_wr_state = SLOT_ABORTING;
    end
  end

  reg g_wr_en;
  reg [1:0] g_wr_status;
  reg [GEN_W-1:0] g_wr_generation;
  reg [CHUNK_W-1:0] g_wr_base;
  reg [WINDOW-1:0] g_wr_done;
  reg [SLOTS_W-1:0] g_wr_slots;
  reg group_freed;

  always @* begin
    g_wr_en         = accept_alloc || free_apply || load_apply || teardown_apply;
    g_wr_status     = cur_status;
    g_wr_generation = cur_generation;
    g_wr_base       = cur_base;
    g_wr_done       = cur_done;
    g_wr_slots      = cur_slots;
    group_freed     = 1'b0;
    if (accept_alloc) begin
      g_wr_slots = cur_slots + (ev_exact ? SLOTS_TWO : SLOTS_ONE);
    end else if (free_apply) begin
      g_wr_slots = freed_slots;
      g_wr_base  = freed_base;
      g_wr_done  = freed_done;
      if (group_empties) begin
        g_wr_status = `KAY_GSTAT_FREE;
        group_freed = 1'b1;
      end
    end else if (load_apply) begin
      g_wr_status     = `KAY_GSTAT_ACTIVE;
      g_wr_generation = ev_generation;
      g_wr_base       = ev_chunk;
      g_wr_done       = {WINDOW{1'b0}};
      g_wr_slots      = {SLOTS_W{1'b0}};
    end else if (teardown_apply) begin
      if (cur_slots == {SLOTS_W{1'b0}}) begin
        g_wr_status = `KAY_GSTAT_FREE;
        group_freed = 1'b1;
      end else begin
        g_wr_status = `KAY_GSTAT_DRAINING;
      end
    end
  end

  assign slot_wr_en          = s_wr_en;
  assign slot_wr_slot        = s_wr_slot;
  assign slot_wr_pair        = s_wr_pair;
  assign slot_wr_cam_valid   = s_wr_cam_valid;
  assign slot_wr_in_use      = s_wr_in_use;
  assign slot_wr_state       = s_wr_state;
  assign slot_wr_alloc       = s_wr_alloc;
  assign slot_wr_group       = ev_group;
  assign slot_wr_chunk       = ev_chunk;
  assign slot_wr_count       = s_wr_count;
  assign slot_wr_bitmap      = s_wr_bitmap;

  assign group_wr_en         = g_wr_en;
  assign group_wr_group      = ev_group;
  assign group_wr_status     = g_wr_status;
  assign group_wr_generation = g_wr_generation;
  assign group_wr_base       = g_wr_base;
  assign group_wr_done       = g_wr_done;
  assign group_wr_slots      = g_wr_slots;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_slot_write_reg  <= 1'b0;
      last_group_write_reg <= 1'b0;
    end else begin
      last_slot_write_reg  <= s_wr_en;
      last_group_write_reg <= g_wr_en;
    end
  end

  always @(posedge clk) begin
    last_slot_index_reg       <= s_wr_slot;
    last_slot_cam_valid_reg   <= s_wr_cam_valid;
    last_slot_in_use_reg      <= s_wr_in_use;
    last_slot_pair_reg        <= s_wr_pair;
    last_slot_state_reg       <= s_wr_state;
    last_slot_alloc_reg       <= s_wr_alloc;
    last_slot_group_reg       <= ev_group;
    last_slot_chunk_reg       <= ev_chunk;
    last_slot_count_reg       <= s_wr_count;
    last_slot_bitmap_reg      <= s_wr_bitmap;
    last_group_index_reg      <= ev_group;
    last_group_status_reg     <= g_wr_status;
    last_group_generation_reg <= g_wr_generation;
    last_group_base_reg       <= g_wr_base;
    last_group_done_reg       <= g_wr_done;
    last_group_slots_reg      <= g_wr_slots;
  end

  assign last_slot_write       = last_slot_write_reg;
  assign last_slot_index       = last_slot_index_reg;
  assign last_slot_cam_valid   = last_slot_cam_valid_reg;
  assign last_slot_group       = last_slot_group_reg;
  assign last_slot_chunk       = last_slot_chunk_reg;
  assign last_group_write      = last_group_write_reg;
  assign last_group_index      = last_group_index_reg;
  assign last_group_generation = last_group_generation_reg;
  assign last_group_base       = last_group_base_reg;
  assign last_group_done       = last_group_done_reg;
  assign last_group_slots      = last_group_slots_reg;

  // ==========================================================================
  // Event outputs
  // ==========================================================================

  reg ctl_done_valid_reg;
  reg freed_valid_reg;
  reg dec_valid_reg;
  reg alloc_valid_reg;
  reg full_valid_reg;
  reg abort_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_done_valid_reg <= 1'b0;
      freed_valid_reg    <= 1'b0;
      dec_valid_reg      <= 1'b0;
      alloc_valid_reg    <= 1'b0;
      full_valid_reg     <= 1'b0;
      abort_valid_reg    <= 1'b0;
    end else begin
      ctl_done_valid_reg <= is_ctl;
      freed_valid_reg    <= group_freed && (free_apply || teardown_apply);
      dec_valid_reg      <= is_desc;
      alloc_valid_reg    <= accept_alloc;
      full_valid_reg     <= (accept_alloc && alloc_full) || (accept_hit && hit_full);
      abort_valid_reg    <= abort_apply;
    end
  end

  reg [GROUP_W-1:0] out_group_reg;
  reg [`KAY_PORT_W-1:0] dec_port_reg;
  reg [REASON_W-1:0] dec_outcome_reg;
  reg [SLOT_W-1:0] out_slot_reg;
  reg [ALLOC_W-1:0] out_alloc_reg;
  reg [CHUNK_W-1:0] out_chunk_reg;
  reg [`KAY_RANK_W-1:0] dec_rank_reg;
  reg dec_credited_reg;
  reg dec_fault_reg;
  reg [COUNT_W-1:0] alloc_count_reg;
  reg [`KAY_TIMEOUT_W-1:0] alloc_timeout_reg;
  reg [`KAY_FMT_W-1:0] alloc_out_fmt_reg;
  reg [`KAY_SCALE_W-1:0] alloc_out_scale_reg;
  reg alloc_sat_policy_reg;

  // A dropped descriptor names the slot it hit, if any
  always @(posedge clk) begin
    out_group_reg <= ev_group;
    dec_port_reg <= ev_port;
    dec_outcome_reg <= outcome;
    out_slot_reg         <= is_desc ? (take_alloc ? free_slot : (hit ? hit_slot : {SLOT_W{1'b0}})) :
                            ev_slot;
    out_alloc_reg        <= is_desc ? (take_alloc ? new_alloc : (hit ? cur_alloc : {ALLOC_W{1'b0}})) :
                            ev_alloc;
    out_chunk_reg <= ev_chunk;
    dec_rank_reg <= ev_rank;
    dec_credited_reg <= ev_credited;
    dec_fault_reg <= is_fault;
    alloc_count_reg <= ev_count;
    alloc_timeout_reg <= ev_timeout;
    alloc_out_fmt_reg <= ev_out_fmt;
    alloc_out_scale_reg <= ev_out_scale;
    alloc_sat_policy_reg <= ev_sat_policy;
  end

  assign ctl_done_valid   = ctl_done_valid_reg;
  assign ctl_done_group   = out_group_reg;
  assign freed_valid      = freed_valid_reg;
  assign freed_group      = out_group_reg;

  assign dec_valid        = dec_valid_reg;
  assign dec_port         = dec_port_reg;
  assign dec_outcome      = dec_outcome_reg;
  assign dec_slot         = out_slot_reg;
  assign dec_alloc        = out_alloc_reg;
  assign dec_group        = out_group_reg;
  assign dec_chunk        = out_chunk_reg;
  assign dec_rank         = dec_rank_reg;
  assign dec_credited     = dec_credited_reg;
  assign dec_fault        = dec_fault_reg;

  assign alloc_valid      = alloc_valid_reg;
  assign alloc_slot       = out_slot_reg;
  assign alloc_alloc      = out_alloc_reg;
  assign alloc_group      = out_group_reg;
  assign alloc_chunk      = out_chunk_reg;
  assign alloc_count      = alloc_count_reg;
  assign alloc_timeout    = alloc_timeout_reg;
  assign alloc_out_fmt    = alloc_out_fmt_reg;
  assign alloc_out_scale  = alloc_out_scale_reg;
  assign alloc_sat_policy = alloc_sat_policy_reg;

  assign full_valid       = full_valid_reg;
  assign full_slot        = out_slot_reg;
  assign full_alloc       = out_alloc_reg;

  assign abort_valid      = abort_valid_reg;
  assign abort_slot       = out_slot_reg;
  assign abort_alloc      = out_alloc_reg;

  // An abort writes the slot's bitmap unchanged, so the commit bypass holds
  // the ranks it had accepted
  assign abort_ranks      = last_slot_bitmap_reg;

  assign s3_known         = !group_unknown;
  assign s3_outcome       = outcome;

endmodule

`default_nettype wire
