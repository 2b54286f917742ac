// ============================================================================
// kay_chunk_tracker_checker.sv
// Assertions for tracker handshakes, slots and group counts
// ============================================================================

`include "kay_defs.vh"

module kay_chunk_tracker_checker #(
    parameter int PORTS       = 8,
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    // Requests
    input logic [             PORTS-1:0] desc_valid,
    input logic [             PORTS-1:0] desc_ready,
    input logic [           PORTS*4-1:0] desc_opcode,
    input logic [PORTS*`KAY_GROUP_W-1:0] desc_group,
    input logic [PORTS*`KAY_CHUNK_W-1:0] desc_chunk,
    input logic [ PORTS*`KAY_RANK_W-1:0] desc_rank,
    input logic [PORTS*`KAY_COUNT_W-1:0] desc_count,
    input logic [  PORTS*`KAY_GEN_W-1:0] desc_generation,
    input logic [ PORTS*MAX_MEMBERS-1:0] desc_members,
    input logic [PORTS*`KAY_QUOTA_W-1:0] desc_quota,
    input logic [             PORTS-1:0] desc_credited,
    input logic [ PORTS*`KAY_COLL_W-1:0] desc_coll,
    input logic [ PORTS*`KAY_RANK_W-1:0] desc_owner,
    input logic [PORTS*`KAY_REASON_W-1:0] desc_fault,
    input logic [             PORTS-1:0] desc_child,
    input logic [             PORTS-1:0] desc_parent2_en,
    input logic [             PORTS-1:0] desc_link,
    input logic [ PORTS*`KAY_PORT_W-1:0] desc_link_port,
    input logic [PORTS*`KAY_LINK_GEN_W-1:0] desc_link_gen,
    input logic                          ctl_valid,
    input logic                          ctl_ready,
    input logic                          ctl_op,
    input logic [      `KAY_GROUP_W-1:0] ctl_group,
    input logic [        `KAY_GEN_W-1:0] ctl_generation,
    input logic [      `KAY_CHUNK_W-1:0] ctl_base,
    input logic                          abreq_valid,
    input logic                          abreq_ready,
    input logic [       `KAY_SLOT_W-1:0] abreq_slot,
    input logic [      `KAY_ALLOC_W-1:0] abreq_alloc,
    input logic                          abreq_force,
    input logic                          free_valid,
    input logic                          free_ready,
    input logic [       `KAY_SLOT_W-1:0] free_slot,
    input logic [      `KAY_ALLOC_W-1:0] free_alloc,
    input logic                          free_completed,
    input logic                          phase_valid,
    input logic [       `KAY_SLOT_W-1:0] phase_slot,
    // Events
    input logic                          dec_valid,
    input logic [       `KAY_PORT_W-1:0] dec_port,
    input logic [     `KAY_REASON_W-1:0] dec_outcome,
    input logic [       `KAY_SLOT_W-1:0] dec_slot,
    input logic [      `KAY_ALLOC_W-1:0] dec_alloc,
    input logic [       `KAY_RANK_W-1:0] dec_rank,
    input logic                          dec_credited,
    input logic [                   3:0] dec_opcode,
    input logic [       `KAY_COLL_W-1:0] dec_coll,
    input logic                          dec_fault,
    input logic                          dec_ack_mirror,
    input logic                          dec_ack_moved,
    input logic [       `KAY_PORT_W-1:0] dec_ack_port,
    input logic                          pbit_wr_valid,
    input logic [      `KAY_GROUP_W-1:0] pbit_wr_group,
    input logic [             PORTS-1:0] pbit_wr_bits,
    input logic [PORTS*`KAY_LINK_GEN_W-1:0] pbit_wr_gens,
    input logic                          alloc_valid,
    input logic [       `KAY_SLOT_W-1:0] alloc_slot,
    input logic [      `KAY_ALLOC_W-1:0] alloc_alloc,
    input logic                          full_valid,
    input logic [       `KAY_SLOT_W-1:0] full_slot,
    input logic [      `KAY_ALLOC_W-1:0] full_alloc,
    input logic                          abort_valid,
    input logic [       `KAY_SLOT_W-1:0] abort_slot,
    input logic [       MAX_MEMBERS-1:0] abort_ranks,
    // Internal state
    input logic                          abreq_seen_reg,
    input logic [             PORTS-1:0] abreq_wait_reg,
    input logic [      `KAY_QUOTA_W-1:0] s3_quota_reg,
    input logic                          s3_valid_reg,
    input logic [                   1:0] s3_kind_reg,
    input logic [       `KAY_SLOT_W-1:0] s3_slot_reg,
    input logic [                   2:0] view_state,
    input logic [                   3:0] s3_opcode_reg,
    input logic                          s3_tree,
    input logic                          slot_wr_en,
    input logic [       `KAY_SLOT_W-1:0] slot_wr_slot,
    input logic                          slot_wr_pair,
    input logic                          slot_wr_cam_valid,
    input logic                          slot_wr_in_use,
    input logic [                   2:0] slot_wr_state,
    input logic [      `KAY_GROUP_W-1:0] slot_wr_group,
    input logic [      `KAY_CHUNK_W-1:0] slot_wr_chunk,
    input logic                          group_wr_en,
    input logic [      `KAY_GROUP_W-1:0] group_wr_group,
    input logic [    `KAY_MEMBERS_W-1:0] group_wr_slots,
    input logic [      `KAY_CHUNK_W-1:0] group_wr_base
);

  localparam int DESC_W = 4 + `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_RANK_W + `KAY_COUNT_W +
                          `KAY_GEN_W + MAX_MEMBERS + `KAY_QUOTA_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // Each port's fields, and a copy of those left waiting at the last edge
  logic [DESC_W-1:0] port_fields[PORTS];
  logic [DESC_W-1:0] held_fields[PORTS];
  logic [ PORTS-1:0] held;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      port_fields[p] = {
        desc_opcode[p*4+:4],
        desc_group[p*`KAY_GROUP_W+:`KAY_GROUP_W],
        desc_chunk[p*`KAY_CHUNK_W+:`KAY_CHUNK_W],
        desc_rank[p*`KAY_RANK_W+:`KAY_RANK_W],
        desc_count[p*`KAY_COUNT_W+:`KAY_COUNT_W],
        desc_generation[p*`KAY_GEN_W+:`KAY_GEN_W],
        desc_members[p*MAX_MEMBERS+:MAX_MEMBERS],
        desc_quota[p*`KAY_QUOTA_W+:`KAY_QUOTA_W]
      };
    end
  end

  // The credit is left out of the held fields, because it may arrive while
  // the descriptor waits
  logic [PORTS-1:0] held_credited;

  always @(posedge clk) begin
    held <= rst_n ? (desc_valid & ~desc_ready) : '0;
    held_credited <= desc_credited;
    for (int p = 0; p < PORTS; p++) held_fields[p] <= port_fields[p];
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_desc_hold :
    assert property (held[p] |-> desc_valid[p] && port_fields[p] == held_fields[p])
    else $error("tracker: descriptor on port %0d withdrawn or changed", p);

    a_desc_credit_kept :
    assert property (held[p] && held_credited[p] |-> desc_credited[p])
    else $error("tracker: descriptor on port %0d lost its credit while waiting", p);

    a_desc_ready :
    assert property (desc_ready[p] |-> desc_valid[p])
    else $error("tracker: ready on idle port %0d", p);
  end

  a_ctl_hold :
  assert property (rst_n && ctl_valid && !ctl_ready |=> ctl_valid && $stable(
      {ctl_op, ctl_group, ctl_generation, ctl_base}
  ))
  else $error("tracker: control request withdrawn or changed");

  a_abreq_hold :
  assert property (rst_n && abreq_valid && !abreq_ready |=> abreq_valid && $stable(
      {abreq_slot, abreq_alloc, abreq_force}
  ))
  else $error("tracker: abort request withdrawn or changed");

  a_free_hold :
  assert property (rst_n && free_valid && !free_ready |=> free_valid && $stable(
      {free_slot, free_alloc, free_completed}
  ))
  else $error("tracker: free request withdrawn or changed");

  a_internal_ready :
  assert property ((!ctl_ready || ctl_valid) && (!abreq_ready || abreq_valid) &&
                   (!free_ready || free_valid))
  else $error("tracker: ready without a request");

  a_one_event :
  assert property ($onehot0({desc_ready, ctl_ready, abreq_ready, free_ready}))
  else $error("tracker: more than one event taken in a cycle");

  // An abort is taken only after its snapshot ports have been served
  a_abort_order :
  assert property (abreq_ready |-> abreq_seen_reg && (abreq_wait_reg == '0))
  else $error("tracker: abort taken before the descriptors it waits for");

  // ==========================================================================
  // Event consistency
  // ==========================================================================

  a_alloc_decision :
  assert property (alloc_valid |-> dec_valid && dec_outcome == `KAY_RSN_ACCEPTED &&
                   dec_slot == alloc_slot && dec_alloc == alloc_alloc)
  else $error("tracker: allocation without its accepting decision");

  a_full_decision :
  assert property (full_valid |-> dec_valid && dec_outcome == `KAY_RSN_ACCEPTED &&
                   dec_slot == full_slot && dec_alloc == full_alloc)
  else $error("tracker: last member without an accepting decision");

  // A descriptor is decided four cycles after it is taken, with its credit
  a_dec_credited :
  assert property (|desc_ready |-> ##4 dec_valid && dec_credited == $past(
      |(desc_ready & desc_credited), 4
  ))
  else $error("tracker: decision credited %0d against its descriptor", dec_credited);

  // A descriptor is decided four cycles after it is taken with its
  // collective, and a fault descriptor with its reason
  logic [`KAY_COLL_W-1:0] coll_taken;
  logic [`KAY_REASON_W-1:0] fault_taken;

  always_comb begin
    coll_taken  = '0;
    fault_taken = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (desc_ready[p]) begin
        coll_taken  = coll_taken | desc_coll[p*`KAY_COLL_W+:`KAY_COLL_W];
        fault_taken = fault_taken | desc_fault[p*`KAY_REASON_W+:`KAY_REASON_W];
      end
    end
  end

  a_dec_coll :
  assert property (|desc_ready |-> ##4 dec_valid && dec_coll == $past(coll_taken, 4))
  else $error("tracker: decision collective %0d against its descriptor", dec_coll);

  a_dec_fault :
  assert property (|desc_ready |-> ##4 dec_valid && (dec_fault == ($past(fault_taken, 4) != 0)) &&
                   (!dec_fault || dec_outcome == $past(fault_taken, 4)))
  else $error("tracker: fault %0d with outcome %0d against its descriptor", dec_fault, dec_outcome);

  // A fault decision follows a commit that wrote no slot or group
  a_fault_no_change :
  assert property (dec_valid && dec_fault |-> !alloc_valid && !full_valid &&
                   !$past(slot_wr_en) && !$past(group_wr_en))
  else $error("tracker: fault decision changed slot %0d or its group", dec_slot);

  a_phase_slot :
  assert property (phase_valid |-> phase_slot < SLOTS)
  else $error("tracker: phase event for slot %0d, SLOTS is %0d", phase_slot, SLOTS);

  // ==========================================================================
  // Tree decisions
  // ==========================================================================

  wire s3_desc = (s3_kind_reg == 2'd0);
  wire s3_ack_or_nack = (s3_opcode_reg == `KAY_OP_ACK) || (s3_opcode_reg == `KAY_OP_NACK_BUSY) ||
                        (s3_opcode_reg == `KAY_OP_NACK_ABORT) ||
                        (s3_opcode_reg == `KAY_OP_NACK_DRAIN);

  // A descriptor is decided four cycles after it is taken, with its opcode
  logic [3:0] opcode_taken;

  always_comb begin
    opcode_taken = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (desc_ready[p]) opcode_taken = opcode_taken | desc_opcode[p*4+:4];
    end
  end

  a_dec_opcode :
  assert property (|desc_ready |-> ##4 dec_valid && dec_opcode == $past(opcode_taken, 4))
  else $error("tracker: decision opcode %0d against its descriptor", dec_opcode);

  a_ack_nack_no_write :
  assert property (s3_desc && s3_ack_or_nack |-> !slot_wr_en)
  else $error("tracker: acknowledgement or parent NACK wrote slot %0d", slot_wr_slot);

  a_alloc_contribution :
  assert property ((alloc_valid || full_valid) |-> dec_opcode == `KAY_OP_CONTRIB)
  else $error("tracker: allocation or last member from opcode %0d", dec_opcode);

  a_tree_outcome_opcode :
  assert property (dec_valid && dec_outcome == `KAY_RSN_REPLAY |-> dec_opcode == `KAY_OP_CONTRIB)
  else $error("tracker: replay decided for opcode %0d", dec_opcode);

  a_reack_opcode :
  assert property (dec_valid && dec_outcome == `KAY_RSN_REACK |-> dec_opcode == `KAY_OP_RESULT)
  else $error("tracker: acknowledge-again decided for opcode %0d", dec_opcode);

  a_parent_nack_opcode :
  assert property (dec_valid && dec_outcome == `KAY_RSN_PARENT_NACK |->
                   dec_opcode inside {`KAY_OP_NACK_BUSY, `KAY_OP_NACK_ABORT, `KAY_OP_NACK_DRAIN})
  else $error("tracker: parent NACK decided for opcode %0d", dec_opcode);

  a_abort_alone :
  assert property (abort_valid |-> !dec_valid)
  else $error("tracker: abort and decision in one cycle");

  a_slot_range :
  assert property (slot_wr_en |-> slot_wr_slot < SLOTS)
  else $error("tracker: slot %0d written, SLOTS is %0d", slot_wr_slot, SLOTS);

  // ==========================================================================
  // Aborts
  // ==========================================================================
  // An abort finds the state that the commit of the cycle before wrote to
  // its slot, or else the state read for it

  localparam logic [1:0] EV_ABORT = 2'd2;
  localparam logic [2:0] SLOT_ABORTING = 3'd2;
  localparam logic [2:0] SLOT_HOLDING = 3'd4;
  localparam logic [2:0] SLOT_RETAINED = 3'd5;

  logic last_wr_en;
  logic [`KAY_SLOT_W-1:0] last_wr_slot;
  logic [2:0] last_wr_state;

  always @(posedge clk) begin
    last_wr_en    <= rst_n && slot_wr_en;
    last_wr_slot  <= slot_wr_slot;
    last_wr_state <= slot_wr_state;
  end

  wire [2:0] abort_found = (last_wr_en && last_wr_slot == s3_slot_reg) ? last_wr_state : view_state;
  wire abort_applied = s3_valid_reg && s3_kind_reg == EV_ABORT && slot_wr_en &&
                       slot_wr_state == SLOT_ABORTING;

  // A slot that holds the parent's result, or is retained, is never aborted
  a_abort_not_held :
  assert property (abort_applied |-> abort_found != SLOT_HOLDING && abort_found != SLOT_RETAINED)
  else $error("tracker: abort applied to slot %0d in state %0d", $sampled(s3_slot_reg),
              $sampled(abort_found));

  // ==========================================================================
  // Shadow of the slot table
  // ==========================================================================

  // An exact chunk writes its even slot and reserves the odd one with it
  logic [SLOTS-1:0] shadow_in_use;
  logic [SLOTS-1:0] shadow_cam;
  logic [SLOTS-1:0] shadow_reserved;
  logic [`KAY_GROUP_W-1:0] shadow_group[SLOTS];
  logic [`KAY_CHUNK_W-1:0] shadow_chunk[SLOTS];
  logic [MAX_MEMBERS-1:0] shadow_ranks[SLOTS];

  wire [`KAY_SLOT_W-1:0] slot_wr_partner = slot_wr_slot ^ `KAY_SLOT_W'(1);
  wire slot_taken = slot_wr_en && slot_wr_in_use && !shadow_in_use[slot_wr_slot];
  wire slot_released = slot_wr_en && !slot_wr_in_use;

  function automatic int key_entries(input logic [`KAY_GROUP_W-1:0] group,
                                     input logic [`KAY_CHUNK_W-1:0] chunk, input int skip);
    int total = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (s != skip && shadow_cam[s] && shadow_group[s] == group && shadow_chunk[s] == chunk)
        total++;
    end
    return total;
  endfunction

  // Slots of the group in use after the commit of this cycle
  function automatic int group_held(input logic [`KAY_GROUP_W-1:0] group);
    int total = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_wr_en && (s == slot_wr_slot || (slot_wr_pair && s == slot_wr_partner))) begin
        if (slot_wr_in_use && slot_wr_group == group) total++;
      end else if (shadow_in_use[s] && shadow_group[s] == group) begin
        total++;
      end
    end
    return total;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_in_use <= '0;
      shadow_cam <= '0;
      shadow_reserved <= '0;
    end else if (slot_wr_en) begin
      shadow_in_use[slot_wr_slot] <= slot_wr_in_use;
      shadow_cam[slot_wr_slot] <= slot_wr_cam_valid;
      shadow_reserved[slot_wr_slot] <= 1'b0;
      shadow_group[slot_wr_slot] <= slot_wr_group;
      shadow_chunk[slot_wr_slot] <= slot_wr_chunk;
      if (slot_wr_pair) begin
        shadow_in_use[slot_wr_partner] <= slot_wr_in_use;
        shadow_cam[slot_wr_partner] <= 1'b0;
        shadow_reserved[slot_wr_partner] <= slot_wr_in_use;
        shadow_group[slot_wr_partner] <= slot_wr_group;
      end
    end
  end

  // Ranks accepted in the current allocation of each slot
  always @(posedge clk) begin
    if (dec_valid && dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode == `KAY_OP_CONTRIB) begin
      if (alloc_valid) shadow_ranks[dec_slot] <= MAX_MEMBERS'(1) << dec_rank;
      else shadow_ranks[dec_slot] <= shadow_ranks[dec_slot] | (MAX_MEMBERS'(1) << dec_rank);
    end
  end

  // Counts over the shadow, taken before the clock edge
  int same_key_entries;
  int held_slots;

  always_comb begin
    same_key_entries = key_entries(slot_wr_group, slot_wr_chunk, slot_wr_slot);
    held_slots = group_held(group_wr_group);
  end

  // ==========================================================================
  // All-gather slots
  // ==========================================================================
  // The ingress gives an all-gather contribution the owner's bit as its
  // member bitmap. The owner's contribution then allocates the slot and is
  // its last member, and the slot accepts no other contribution.

  for (genvar p = 0; p < PORTS; p++) begin : g_gather_port
    wire [`KAY_RANK_W-1:0] owner = desc_owner[p*`KAY_RANK_W+:`KAY_RANK_W];

    a_gather_members :
    assert property (desc_valid[p] && desc_coll[p*`KAY_COLL_W+:`KAY_COLL_W] == `KAY_COLL_GATHER &&
                     desc_opcode[p*4+:4] == `KAY_OP_CONTRIB &&
                     desc_fault[p*`KAY_REASON_W+:`KAY_REASON_W] == `KAY_RSN_ACCEPTED |->
                     32'(owner) < MAX_MEMBERS &&
                     desc_members[p*MAX_MEMBERS+:MAX_MEMBERS] == (MAX_MEMBERS'(1) << owner))
    else $error("tracker: all-gather descriptor on port %0d with members %h, owner %0d", p,
                desc_members[p*MAX_MEMBERS+:MAX_MEMBERS], owner);
  end

  // Slots whose current allocation is an all-gather chunk
  logic [SLOTS-1:0] shadow_gather;

  wire accepted_contribution = dec_valid && dec_outcome == `KAY_RSN_ACCEPTED &&
                               dec_opcode == `KAY_OP_CONTRIB;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_gather <= '0;
    end else if (alloc_valid) begin
      shadow_gather[alloc_slot] <= (dec_coll == `KAY_COLL_GATHER);
    end
  end

  a_gather_full :
  assert property (alloc_valid && dec_coll == `KAY_COLL_GATHER |-> full_valid)
  else $error("tracker: all-gather slot %0d allocated without its last member", alloc_slot);

  a_gather_once :
  assert property (accepted_contribution && !alloc_valid |-> !shadow_gather[dec_slot])
  else $error("tracker: all-gather slot %0d accepted a second contribution, rank %0d", dec_slot,
              dec_rank);

  // The ranks handed on with an abort are those the slot had accepted
  a_abort_ranks :
  assert property (abort_valid |-> abort_ranks == shadow_ranks[abort_slot])
  else $error("tracker: abort of slot %0d hands on ranks %h, slot holds %h", abort_slot,
              abort_ranks, shadow_ranks[abort_slot]);

  a_rank_once :
  assert property (dec_valid && dec_outcome == `KAY_RSN_ACCEPTED &&
                   dec_opcode == `KAY_OP_CONTRIB && !alloc_valid |->
                   !shadow_ranks[dec_slot][dec_rank])
  else $error("tracker: rank %0d counted twice in slot %0d", dec_rank, dec_slot);

  a_cam_unique :
  assert property (slot_wr_en && slot_wr_cam_valid |-> same_key_entries == 0)
  else $error("tracker: group %0d chunk %0d in two CAM entries", slot_wr_group, slot_wr_chunk);

  a_alloc_free_slot :
  assert property (alloc_valid |-> $past(slot_taken))
  else $error("tracker: slot %0d allocated while in use", alloc_slot);

  a_free_once :
  assert property (slot_released |-> shadow_in_use[slot_wr_slot])
  else $error("tracker: slot %0d freed twice", slot_wr_slot);

  a_cam_in_use :
  assert property (slot_wr_en && slot_wr_cam_valid |-> slot_wr_in_use)
  else $error("tracker: slot %0d searched while not in use", slot_wr_slot);

  // ==========================================================================
  // Slot pairs
  // ==========================================================================

  // Free slots whose partner is in use, before the commit of this cycle
  logic [SLOTS-1:0] half_free;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) half_free[s] = !shadow_in_use[s] && shadow_in_use[s^1];
  end

  a_pair_even :
  assert property (slot_wr_en && slot_wr_pair |-> !slot_wr_slot[0])
  else $error("tracker: exact chunk written to odd slot %0d", slot_wr_slot);

  a_pair_taken_free :
  assert property (slot_taken && slot_wr_pair |-> !shadow_in_use[slot_wr_partner])
  else $error("tracker: exact chunk took slot %0d with its partner in use", slot_wr_slot);

  // No event writes a reserved odd slot, so none allocates, frees or aborts it
  a_reserved_kept :
  assert property (slot_wr_en |-> !shadow_reserved[slot_wr_slot])
  else $error("tracker: reserved slot %0d written", slot_wr_slot);

  a_reserved_not_decided :
  assert property (dec_valid |-> !shadow_reserved[dec_slot])
  else $error("tracker: decision names reserved slot %0d", dec_slot);

  a_reserved_not_aborted :
  assert property (abort_valid |-> !shadow_reserved[abort_slot])
  else $error("tracker: abort names reserved slot %0d", abort_slot);

  a_reserved_not_full :
  assert property (full_valid |-> !shadow_reserved[full_slot])
  else $error("tracker: full event names reserved slot %0d", full_slot);

  // An ordinary chunk takes a slot of a free pair only when no half-used
  // slot is free
  a_half_used_first :
  assert property (slot_taken && !slot_wr_pair && (half_free != '0) |-> half_free[slot_wr_slot])
  else $error("tracker: slot %0d of a free pair taken, half-used slots %b free", slot_wr_slot,
              half_free);

  // The group count matches the slots it holds, and allocation keeps the quota
  a_group_slots :
  assert property (group_wr_en |-> group_wr_slots == held_slots)
  else
    $error(
        "tracker: group %0d counts %0d slots, holds %0d", group_wr_group, group_wr_slots, held_slots
    );


  // ==========================================================================
  // Second tree
  // ==========================================================================
  // The fields of the descriptor taken, which its decision and its port bit
  // write see four cycles later

  localparam int GEN_W = `KAY_LINK_GEN_W;

  logic taken_child;
  logic taken_parent2;
  logic taken_link;
  logic [`KAY_PORT_W-1:0] taken_link_port;
  logic [GEN_W-1:0] taken_link_gen;
  logic [`KAY_GROUP_W-1:0] taken_group;

  always_comb begin
    taken_child = 1'b0;
    taken_parent2 = 1'b0;
    taken_link = 1'b0;
    taken_link_port = '0;
    taken_link_gen = '0;
    taken_group = ctl_group;
    for (int p = 0; p < PORTS; p++) begin
      if (desc_ready[p]) begin
        taken_child = desc_child[p] && desc_opcode[p*4+:4] == `KAY_OP_CONTRIB &&
                      desc_fault[p*`KAY_REASON_W+:`KAY_REASON_W] == `KAY_RSN_ACCEPTED;
        taken_parent2 = desc_parent2_en[p];
        taken_link = desc_link[p];
        taken_link_port = desc_link_port[p*`KAY_PORT_W+:`KAY_PORT_W];
        taken_link_gen = desc_link_gen[p*GEN_W+:GEN_W];
        taken_group = desc_group[p*`KAY_GROUP_W+:`KAY_GROUP_W];
      end
    end
  end

  wire taken_load = ctl_ready && ctl_op == `KAY_CTL_LOAD;

  // Port bits of every group as last written, and the groups loaded since
  // the reset
  logic [PORTS-1:0] shadow_bits[`KAY_GROUPS];
  logic [PORTS*GEN_W-1:0] shadow_gens[`KAY_GROUPS];
  logic [`KAY_GROUPS-1:0] shadow_loaded;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_loaded <= '0;
    end else if (pbit_wr_valid) begin
      shadow_bits[pbit_wr_group] <= pbit_wr_bits;
      shadow_gens[pbit_wr_group] <= pbit_wr_gens;
      if ($past(taken_load, 4)) shadow_loaded[pbit_wr_group] <= 1'b1;
    end
  end

  wire [`KAY_PORT_W-1:0] write_port = $past(taken_link_port, 4);
  wire [GEN_W-1:0] write_gen = $past(taken_link_gen, 4);
  wire [GEN_W-1:0] stored_gen = shadow_gens[pbit_wr_group][write_port*GEN_W+:GEN_W];
  wire write_stale = (stored_gen - write_gen) == GEN_W'(1);
  wire write_child = pbit_wr_valid && $past(taken_child, 4) && shadow_loaded[pbit_wr_group];

  // Port bits on every port but the partial's own, as a write leaves them
  logic [PORTS-1:0] other_ports;

  always_comb begin
    for (int p = 0; p < PORTS; p++) other_ports[p] = (p != write_port);
  end

  wire others_kept = ((pbit_wr_bits ^ shadow_bits[pbit_wr_group]) & ~other_ports) ==
                     (pbit_wr_bits ^ shadow_bits[pbit_wr_group]);
  logic gens_kept;

  always_comb begin
    gens_kept = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      if (other_ports[p] && pbit_wr_gens[p*GEN_W+:GEN_W] !=
          shadow_gens[pbit_wr_group][p*GEN_W+:GEN_W])
        gens_kept = 1'b0;
    end
  end

  a_pbit_source :
  assert property (pbit_wr_valid |-> $past(taken_load || taken_child, 4) &&
                   pbit_wr_group == $past(taken_group, 4))
  else $error("tracker: port bits of group %0d written without a child partial or LOAD",
              $sampled(pbit_wr_group));

  a_pbit_every_child :
  assert property (dec_valid && $past(taken_child, 4) && dec_outcome != `KAY_RSN_UNKNOWN |->
                   pbit_wr_valid)
  else $error("tracker: child partial of group %0d decided without its port bit write",
              $past(taken_group, 4));

  a_pbit_load_clear :
  assert property (pbit_wr_valid && $past(taken_load, 4) |-> pbit_wr_bits == '0 &&
                   pbit_wr_gens == '0)
  else $error("tracker: LOAD of group %0d left port bits", $sampled(pbit_wr_group));

  // A partial one generation behind the stored one leaves the word, and any
  // other moves its own port to the link it came by
  a_pbit_stale_kept :
  assert property (write_child && write_stale |->
                   pbit_wr_bits == shadow_bits[pbit_wr_group] &&
                   pbit_wr_gens == shadow_gens[pbit_wr_group])
  else $error("tracker: stale partial of generation %0d moved the port bits of group %0d",
              $sampled(write_gen), $sampled(pbit_wr_group));

  a_pbit_newest :
  assert property (write_child && !write_stale |-> pbit_wr_bits[write_port] == $past(
      taken_link, 4
  ) && pbit_wr_gens[write_port*GEN_W+:GEN_W] == write_gen && others_kept && gens_kept)
  else $error("tracker: partial of generation %0d on port %0d set port bits %b of group %0d",
              $sampled(write_gen), $sampled(write_port), $sampled(pbit_wr_bits),
              $sampled(pbit_wr_group));

  // The acknowledgement mirror of groups with a second parent port
  a_ack_moved_mirror :
  assert property (dec_valid && dec_ack_moved |-> dec_ack_mirror &&
                   dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode == `KAY_OP_RESULT &&
                   dec_ack_port != dec_port)
  else $error("tracker: acknowledgement of outcome %0d moved to port %0d", $sampled(dec_outcome),
              $sampled(dec_ack_port));

  a_ack_mirror_case :
  assert property (dec_valid && dec_ack_mirror |-> $past(taken_parent2, 4) &&
                   (dec_ack_moved || dec_outcome == `KAY_RSN_REACK))
  else $error("tracker: acknowledgement mirror for outcome %0d", $sampled(dec_outcome));

  a_ack_reack_mirror :
  assert property (dec_valid && dec_outcome == `KAY_RSN_REACK && $past(taken_parent2, 4) |->
                   dec_ack_mirror && !dec_ack_moved)
  else $error("tracker: acknowledgement sent again on one parent port only");

  // Window base of every group, from the group commits
  logic [`KAY_CHUNK_W-1:0] shadow_base[`KAY_GROUPS];

  always @(posedge clk) begin
    if (group_wr_en) shadow_base[group_wr_group] <= group_wr_base;
  end

  // Only the base chunk of a tree group may go beyond the quota
  wire quota_exempt = s3_tree && (slot_wr_chunk == shadow_base[slot_wr_group]);

  a_quota :
  assert property (slot_taken |-> group_wr_en && (group_wr_slots <= s3_quota_reg || quota_exempt))
  else $error("tracker: group %0d above its quota", group_wr_group);

endmodule

bind kay_chunk_tracker kay_chunk_tracker_checker #(
    .PORTS      (PORTS),
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_chunk_tracker_checker (.*);
