// ============================================================================
// kay_replicator_checker.sv
// Assertions for the replicator handshakes, marks and slot tracking
// ============================================================================

`include "kay_defs.vh"

module kay_replicator_checker #(
    parameter int PORTS       = 8,
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64,
    parameter int MASK_W      = PORTS * MAX_MEMBERS
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rep_valid,
    input logic                           rep_ready,
    input logic [        `KAY_SLOT_W-1:0] rep_slot,
    input logic [       `KAY_ALLOC_W-1:0] rep_alloc,
    input logic [        `KAY_WORK_W-1:0] rep_kind,
    input logic [       `KAY_GROUP_W-1:0] rep_group,
    input logic [       `KAY_CHUNK_W-1:0] rep_chunk,
    input logic [       `KAY_COUNT_W-1:0] rep_count,
    input logic [        MAX_MEMBERS-1:0] rep_members,
    input logic [        `KAY_RANK_W-1:0] rep_owner,
    input logic                           rep_seq,
    input logic                           rep_wr_valid,
    input logic [       `KAY_GROUP_W-1:0] rep_wr_group,
    input logic [      `KAY_REDUCE_W-1:0] rep_wr_reduce,
    input logic [        `KAY_COLL_W-1:0] rep_wr_coll,
    input logic                           status_valid,
    input logic [       `KAY_GROUP_W-1:0] status_group,
    input logic [        `KAY_GROUPS-1:0] status_pending,
    input logic [              PORTS-1:0] status_targets,
    input logic [              PORTS-1:0] status_done,
    input logic [              PORTS-1:0] status_lock_reg,
    input logic                           dec_valid,
    input logic [        `KAY_PORT_W-1:0] dec_port,
    input logic [       `KAY_GROUP_W-1:0] dec_group,
    input logic                           dec_credited,
    input logic                           dec_fault,
    input logic                           defer,
    input logic                           take,
    input logic                           group_go,
    input logic [              PORTS-1:0] group_grant,
    input logic [              PORTS-1:0] group_held,
    input logic [              PORTS-1:0] group_load,
    input logic [              PORTS-1:0] fetch_request,
    input logic [              PORTS-1:0] fetch_grant,
    input logic [  PORTS*`KAY_GROUPS-1:0] busy_marks,
    input logic                           stage_valid_reg,
    input logic [        `KAY_SLOT_W-1:0] stage_slot_reg,
    input logic [        `KAY_WORK_W-1:0] stage_kind_reg,
    input logic [        `KAY_RANK_W-1:0] stage_owner_reg,
    input logic [             MASK_W-1:0] mask_word,
    input logic [        `KAY_COLL_W-1:0] mask_coll,
    input logic [              PORTS-1:0] push_valid,
    input logic [  PORTS*MAX_MEMBERS-1:0] push_members,
    input logic [  PORTS*MAX_MEMBERS-1:0] push_children,
    input logic [              PORTS-1:0] moved,
    input logic [        PORTS*PORTS-1:0] move_into,
    input logic [              PORTS-1:0] item_valid,
    input logic [  PORTS*MAX_MEMBERS-1:0] item_members,
    input logic [  PORTS*MAX_MEMBERS-1:0] item_children,
    input logic [              PORTS-1:0] item_held,
    input logic [        `KAY_PORT_W-1:0] link_port,
    input logic [              PORTS-1:0] work_held,
    input logic [              PORTS-1:0] work_partial,
    input logic [              PORTS-1:0] work_valid,
    input logic [              PORTS-1:0] work_ready,
    input logic [  PORTS*`KAY_WORK_W-1:0] work_kind,
    input logic [  PORTS*`KAY_SLOT_W-1:0] work_slot,
    input logic [ PORTS*`KAY_CHUNK_W-1:0] work_chunk,
    input logic [ PORTS*`KAY_COUNT_W-1:0] work_count,
    input logic [            PORTS*8-1:0] work_flags,
    input logic [PORTS*`KAY_REDUCE_W-1:0] work_reduce,
    input logic [  PORTS*`KAY_COLL_W-1:0] work_coll,
    input logic [  PORTS*MAX_MEMBERS-1:0] work_members,
    input logic [  PORTS*MAX_MEMBERS-1:0] work_children,
    input logic [              SLOTS-1:0] busy_reg,
    input logic [        SLOTS*PORTS-1:0] pending_reg,
    input logic [        SLOTS*PORTS-1:0] void_owed_reg,
    input logic [              SLOTS-1:0] ecc_reg,
    input logic [              SLOTS-1:0] partial_owed,
    input logic [              PORTS-1:0] copy_taken_valid,
    input logic [  PORTS*`KAY_SLOT_W-1:0] copy_taken_slot,
    input logic [              PORTS-1:0] copy_taken_ecc,
    input logic                           copied_valid,
    input logic [        `KAY_SLOT_W-1:0] copied_slot,
    input logic                           copied_seq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int GROUPS = `KAY_GROUPS;
  localparam int MM = MAX_MEMBERS;

  // ==========================================================================
  // Completion requests
  // ==========================================================================

  // The sampled rst_n keeps the cycle that leaves reset out of the holds
  a_rep_hold :
  assert property (rst_n && rep_valid && !rep_ready |=> rep_valid && $stable(
      {rep_slot, rep_alloc, rep_kind, rep_group, rep_chunk, rep_count, rep_members, rep_owner}
  ))
  else $error("%m: completion request changed before it was taken");

  a_rep_slot_range :
  assert property (rep_valid |-> rep_slot < SLOTS)
  else $error("%m: completion request for slot %0d", rep_slot);

  a_rep_kind :
  assert property (rep_valid |-> rep_kind inside {`KAY_WORK_RESULT, `KAY_WORK_ABORT,
      `KAY_WORK_PARTIAL, `KAY_WORK_REPLAY})
  else $error("%m: completion request of kind %0d", rep_kind);

  // A slot comes back only after its copies were taken, except that the
  // result or abort after a voided partial may come while the partial owes
  // copies. The kind of each slot's last request is kept here.
  logic [`KAY_WORK_W-1:0] slot_kind[SLOTS];

  always_ff @(posedge clk) begin
    if (rep_valid && rep_ready) begin
      slot_kind[rep_slot] <= rep_kind;
    end
  end

  a_rep_slot_idle :
  assert property (rep_valid && rep_ready |-> (!busy_reg[rep_slot]
      && !(stage_valid_reg && stage_slot_reg == rep_slot)) ||
      (slot_kind[rep_slot] == `KAY_WORK_PARTIAL &&
       rep_kind inside {`KAY_WORK_RESULT, `KAY_WORK_ABORT}))
  else
    $error(
        "%m: slot %0d replicated again as kind %0d before the copies of kind %0d were taken",
        rep_slot,
        rep_kind,
        slot_kind[rep_slot]
    );

  a_rep_count :
  assert property (rep_valid && rep_kind != `KAY_WORK_ABORT |-> rep_count != 0)
  else $error("%m: copy request with count 0");

  // Requests are never refused for lack of room
  a_rep_ready_gap :
  assert property (!rep_ready ##1 !rep_ready |=> rep_ready)
  else $error("%m: rep_ready low for three cycles in a row");

  // ==========================================================================
  // Marks and the shared mask read
  // ==========================================================================

  a_defer_port :
  assert property (defer |-> dec_valid && dec_port < PORTS)
  else $error("%m: refusal without a credit on port %0d", dec_port);

  // A mark set in the cycle it is served stays set, unless a LOAD clears it
  a_mark_set :
  assert property (defer && !(rep_wr_valid && rep_wr_group == dec_group) |=> busy_marks[$past(
      dec_port
  )*GROUPS+$past(
      dec_group
  )])
  else $error("%m: group %0d not marked on port %0d", $past(dec_group), $past(dec_port));

  for (genvar p = 0; p < PORTS; p++) begin : g_clear
    a_load_clears :
    assert property (rep_wr_valid |=> !busy_marks[p*GROUPS+$past(rep_wr_group)])
    else $error("%m: port %0d keeps the busy mark of reloaded group %0d", p, $past(rep_wr_group));
  end

  a_status_marked :
  assert property (status_valid && status_targets != '0 |=> status_pending[$past(status_group)])
  else $error("%m: status request for group %0d not pending", $past(status_group));

  // LOAD refuses operator code 3, so the copy never holds it
  a_load_reduce :
  assert property (rep_wr_valid |-> rep_wr_reduce != 2'd3)
  else $error("%m: group %0d loaded with operator 3", rep_wr_group);

  // LOAD refuses collective 3
  a_load_coll :
  assert property (rep_wr_valid |-> rep_wr_coll != 2'd3)
  else $error("%m: group %0d loaded with collective 3", rep_wr_group);

  // A fault without a credit marks its group as a busy refusal does
  a_fault_defer :
  assert property (dec_valid && dec_fault && !dec_credited |-> defer)
  else $error("%m: uncredited fault decision for group %0d not marked", dec_group);

  a_read_once :
  assert property (!(take && group_go))
  else $error("%m: completion request and served mark read the masks together");

  a_group_grant :
  assert property (group_go |-> $onehot(group_grant) && (group_grant & group_held) == '0)
  else $error("%m: group grant %b with held items %b", group_grant, group_held);

  a_fetch_grant :
  assert property ($onehot0(fetch_grant) && (fetch_grant & ~fetch_request) == '0)
  else $error("%m: slot table grant %b for requests %b", fetch_grant, fetch_request);

  // A waiting completion request gets the next turn
  a_turns :
  assert property (rep_valid && group_go |=> !(rep_valid && group_go))
  else $error("%m: two served marks passed a waiting completion request");

  // ==========================================================================
  // Owner-only delivery
  // ==========================================================================
  // A reduce-scatter result and an all-gather abort are pushed only to the
  // port whose member mask holds the owner, naming the owner alone. LOAD
  // keeps the port masks apart, so that is one port at most. The owner of
  // each slot's request is kept here to check the items as they leave.

  wire [MM-1:0] owner_hot = {{(MM - 1) {1'b0}}, 1'b1} << stage_owner_reg;
  wire stage_scatter_result = stage_valid_reg && (stage_kind_reg == `KAY_WORK_RESULT)
      && (mask_coll == `KAY_COLL_SCATTER);
  wire stage_gather_abort = stage_valid_reg && (stage_kind_reg == `KAY_WORK_ABORT)
      && (mask_coll == `KAY_COLL_GATHER);
  logic [PORTS-1:0] owner_port;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      owner_port[p] = |(mask_word[p*MM+:MM] & owner_hot);
    end
  end

  a_scatter_owner_port :
  assert property (stage_scatter_result |-> push_valid == owner_port && $onehot0(push_valid))
  else
    $error(
        "%m: reduce-scatter result of slot %0d pushed to ports %b, owner %0d on ports %b",
        stage_slot_reg,
        push_valid,
        stage_owner_reg,
        owner_port
    );

  a_gather_abort_owner_port :
  assert property (stage_gather_abort |-> push_valid == owner_port)
  else
    $error(
        "%m: all-gather abort of slot %0d pushed to ports %b, owner %0d on ports %b",
        stage_slot_reg,
        push_valid,
        stage_owner_reg,
        owner_port
    );

  // ==========================================================================
  // Second ports
  // ==========================================================================
  // LOAD lets a port move only when its one rank is a child, onto a port
  // without members of the group that no other port names.

  logic [MM-1:0] push_union;
  logic [MM-1:0] item_union;

  always_comb begin
    push_union = '0;
    item_union = '0;
    for (int p = 0; p < PORTS; p++) begin
      push_union |= {MM{push_valid[p]}} & (push_members[p*MM+:MM] | push_children[p*MM+:MM]);
      item_union |= {MM{item_valid[p]}} & (item_members[p*MM+:MM] | item_children[p*MM+:MM]);
    end
  end

  a_move_keeps_receivers :
  assert property (stage_valid_reg && stage_kind_reg != `KAY_WORK_REPLAY |->
      item_union == push_union && $countones(item_valid) == $countones(push_valid))
  else $error("%m: slot %0d receivers %h before the move and %h after", stage_slot_reg,
              push_union, item_union);

  // A replay keeps every item and adds a copy on each alt port
  a_replay_both :
  assert property (stage_valid_reg && stage_kind_reg == `KAY_WORK_REPLAY |->
      item_union == push_union && (item_valid & push_valid) == push_valid)
  else $error("%m: replay of slot %0d pushed to ports %b from %b", stage_slot_reg, item_valid,
              push_valid);

  a_partial_link :
  assert property (stage_valid_reg && stage_kind_reg == `KAY_WORK_PARTIAL |->
      item_valid == push_valid && (push_valid & ~(PORTS'(1) << link_port)) == '0)
  else $error("%m: partial of slot %0d pushed to ports %b, uplink port %0d", stage_slot_reg,
              item_valid, link_port);

  for (genvar q = 0; q < PORTS; q++) begin : g_move
    a_move_child_only :
    assert property (stage_valid_reg && moved[q] && push_valid[q] |->
        push_members[q*MM+:MM] == '0 && $onehot(push_children[q*MM+:MM]))
    else $error("%m: port %0d moved with members %h and children %h", q,
                push_members[q*MM+:MM], push_children[q*MM+:MM]);

    a_move_onto_free :
    assert property (stage_valid_reg && (move_into[q*PORTS+:PORTS] & push_valid) != '0 |->
        $onehot(move_into[q*PORTS+:PORTS] & push_valid) && !push_valid[q] && !moved[q])
    else $error("%m: items of ports %b moved onto port %0d, which has its own",
                move_into[q*PORTS+:PORTS] & push_valid, q);

    a_held_children :
    assert property (stage_valid_reg && item_held[q] |->
        stage_kind_reg == `KAY_WORK_ABORT && item_children[q*MM+:MM] != '0)
    else $error("%m: held flag on port %0d item of kind %0d", q, stage_kind_reg);

    a_held_item :
    assert property (work_valid[q] && work_held[q] |->
        work_kind[q*`KAY_WORK_W+:`KAY_WORK_W] == `KAY_WORK_ABORT && work_children[q*MM+:MM] != '0)
    else $error("%m: port %0d work item with the held flag", q);
  end

  logic [`KAY_RANK_W-1:0] slot_owner[SLOTS];

  always_ff @(posedge clk) begin
    if (rep_valid && rep_ready) begin
      slot_owner[rep_slot] <= rep_owner;
    end
  end

  // ==========================================================================
  // Work queues
  // ==========================================================================

  // Slots pushed to each port and not yet taken by its egress
  logic [SLOTS-1:0] in_port[PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PORTS; p++) in_port[p] <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (work_valid[p] && work_ready[p] && !(work_kind[p*`KAY_WORK_W+:`KAY_WORK_W] inside
            {`KAY_WORK_GROUP_BUSY, `KAY_WORK_STATUS})) begin
          in_port[p][work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]] <= 1'b0;
        end
        if (stage_valid_reg && item_valid[p]) begin
          in_port[p][stage_slot_reg] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    wire [`KAY_WORK_W-1:0] kind = work_kind[p*`KAY_WORK_W+:`KAY_WORK_W];

    // A status item is released once, after its serve
    a_status_done_locked :
    assert property (status_done[p] |-> status_lock_reg[p])
    else $error("%m: port %0d reported a status item it was not given", p);

    wire [`KAY_COLL_W-1:0] coll = work_coll[p*`KAY_COLL_W+:`KAY_COLL_W];
    wire [MM-1:0] item_owner = {{(MM - 1) {1'b0}}, 1'b1}
        << slot_owner[work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]];

    a_owner_push :
    assert property ((stage_scatter_result || stage_gather_abort) && push_valid[p] |->
        push_members[p*MM+:MM] == (owner_hot & ~push_children[p*MM+:MM]) &&
        (push_children[p*MM+:MM] & ~owner_hot) == '0)
    else
      $error(
          "%m: owner-only item for port %0d names members %h and children %h, owner %0d",
          p,
          push_members[p*MM+:MM],
          push_children[p*MM+:MM],
          stage_owner_reg
      );

    // A tree group is never loaded with another collective than allreduce,
    // so the owner is a member, but the rule holds for a child as well
    a_owner_item :
    assert property (work_valid[p] && !work_partial[p] &&
        ((kind == `KAY_WORK_RESULT && coll == `KAY_COLL_SCATTER) ||
        (kind == `KAY_WORK_ABORT && coll == `KAY_COLL_GATHER)) |->
        (work_members[p*MM+:MM] | work_children[p*MM+:MM]) == item_owner)
    else
      $error(
          "%m: owner-only item of slot %0d on port %0d names %h and %h, owner bit %h",
          work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W],
          p,
          work_members[p*MM+:MM],
          work_children[p*MM+:MM],
          item_owner
      );

    a_group_load_free :
    assert property (group_load[p] |-> !group_held[p])
    else $error("%m: port %0d group item loaded over a held one", p);

    a_group_fields :
    assert property (work_valid[p] && kind inside {`KAY_WORK_GROUP_BUSY, `KAY_WORK_STATUS} |->
        work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W] == '0 &&
        work_chunk[p*`KAY_CHUNK_W+:`KAY_CHUNK_W] == '0 &&
        work_count[p*`KAY_COUNT_W+:`KAY_COUNT_W] == '0 &&
        work_children[p*MM+:MM] == '0 && work_members[p*MM+:MM] != '0)
    else $error("%m: group item for port %0d with slot, chunk, count or children", p);

    a_busy_flags :
    assert property (work_valid[p] && kind == `KAY_WORK_GROUP_BUSY |-> work_flags[p*8+:8] == '0)
    else $error("%m: group busy item for port %0d with flags", p);

    // A partial item reads the slot table, which may hold the fields of the
    // request that followed it when the partial was voided, so only its
    // partial bit is sure
    a_receivers :
    assert property (work_valid[p] && !work_partial[p] && kind != `KAY_WORK_PARTIAL |->
        (work_members[p*MM+:MM] | work_children[p*MM+:MM]) != '0 &&
        (work_members[p*MM+:MM] & work_children[p*MM+:MM]) == '0)
    else $error("%m: port %0d item without receivers, or a rank in both sets", p);

    // The kind is taken from the port slice, because Verilator 5.052 gives the
    // copies of a generate-local net one shared $past register.
    a_hold :
    assert property (rst_n && work_valid[p] && !work_ready[p] |=> work_valid[p] && $stable(
        {work_kind[p*`KAY_WORK_W+:`KAY_WORK_W], work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W], work_members[p*MM+:MM],
         work_reduce[p*`KAY_REDUCE_W+:`KAY_REDUCE_W], work_coll[p*`KAY_COLL_W+:`KAY_COLL_W],
         work_held[p]}
    ))
    else $error("%m: port %0d work item changed before it was taken", p);

    a_partial_bit :
    assert property (work_valid[p] && (kind == `KAY_WORK_PARTIAL || work_partial[p]) |->
        work_partial[p] && work_members[p*MM+:MM] == '0 && work_children[p*MM+:MM] == '0 &&
        !work_held[p])
    else $error("%m: port %0d partial item without its bit, or with receivers", p);

    // A slot is in a port's queue at most once, the request after a voided
    // partial included, since LOAD keeps members and children off the
    // parent ports
    a_port_once :
    assert property (stage_valid_reg && item_valid[p] |-> !in_port[p][stage_slot_reg])
    else $error("%m: slot %0d pushed to port %0d while its item is still there", stage_slot_reg,
                p);

    a_taken_owed :
    assert property (copy_taken_valid[p] |->
        pending_reg[copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]*PORTS+p] ||
        void_owed_reg[copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]*PORTS+p])
    else
      $error(
          "%m: port %0d reported slot %0d, which owed it no copy",
          p,
          copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]
      );
  end

  // ==========================================================================
  // Copied reports
  // ==========================================================================
  // The slot may be staged again in the cycle of the grant, so that its
  // report covers the earlier request alone.

  a_copied_done :
  assert property (copied_valid |-> (pending_reg[copied_slot*PORTS+:PORTS] == '0
      && !busy_reg[copied_slot]) ||
      ($past(stage_valid_reg) && $past(stage_slot_reg) == copied_slot))
  else $error("%m: slot %0d reported copied while a copy is owed", copied_slot);

  // ==========================================================================
  // Copies owed by a voided partial
  // ==========================================================================
  // At the stage of a request for a slot that still owes copies, which only
  // a voided partial can, the ports owing move to void_owed and the new
  // request's ports become the slot's owed set. A take of a void_owed port
  // never reaches the slot's error.

  logic [`KAY_WORK_W-1:0] staged_kind[SLOTS];
  logic [      PORTS-1:0] stage_owed;
  logic [      SLOTS-1:0] owed_error;

  always_ff @(posedge clk) begin
    if (stage_valid_reg) begin
      staged_kind[stage_slot_reg] <= stage_kind_reg;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      stage_owed[p] = (pending_reg[stage_slot_reg*PORTS+p] ||
          void_owed_reg[stage_slot_reg*PORTS+p]) && !(copy_taken_valid[p] &&
          copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W] == stage_slot_reg);
    end
    owed_error = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (copy_taken_valid[p] && copy_taken_ecc[p] &&
            copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W] == s && pending_reg[s*PORTS+p] &&
            !void_owed_reg[s*PORTS+p]) begin
          owed_error[s] = 1'b1;
        end
      end
    end
  end

  a_owed_apart :
  assert property ((pending_reg & void_owed_reg) == '0)
  else $error("%m: a slot owes a port copies of two requests");

  a_move_partial :
  assert property (stage_valid_reg && busy_reg[stage_slot_reg] &&
      pending_reg[stage_slot_reg*PORTS+:PORTS] != '0 |->
      staged_kind[stage_slot_reg] == `KAY_WORK_PARTIAL)
  else $error("%m: slot %0d staged while a request of kind %0d owes copies", stage_slot_reg,
              staged_kind[stage_slot_reg]);

  // LOAD keeps members and children off the parent ports
  a_push_not_owed :
  assert property (stage_valid_reg |-> (item_valid & stage_owed) == '0)
  else $error("%m: slot %0d pushed to ports %b, of which %b still owe it a copy",
              stage_slot_reg, item_valid, stage_owed);

  a_stage_owed :
  assert property (stage_valid_reg |=> pending_reg[$past(
      stage_slot_reg
  )*PORTS+:PORTS] == $past(
      item_valid
  ) && (void_owed_reg[$past(
      stage_slot_reg
  )*PORTS+:PORTS] & $past(
      stage_owed
  )) == $past(
      stage_owed
  ))
  else $error("%m: slot %0d lost a copy owed at its stage", $past(stage_slot_reg));

  // Completion registers partial_owed, so it must be set before the
  // request that passed the partial can be reported
  a_owed_shown :
  assert property (stage_valid_reg && stage_owed != '0 |=> partial_owed[$past(stage_slot_reg)])
  else $error("%m: slot %0d owes copies of a voided partial without partial_owed",
              $past(stage_slot_reg));

  for (genvar s = 0; s < SLOTS; s++) begin : g_error
    a_void_error :
    assert property (!ecc_reg[s] && !owed_error[s] |=> !ecc_reg[s])
    else $error("%m: slot %0d took an error from a copy it did not owe its request", s);
  end

  // The report carries the sequence bit of the last request of the slot
  // staged before the grant, the cycle before the report
  logic             take_seq_reg;
  logic [SLOTS-1:0] staged_seq_reg;
  logic [SLOTS-1:0] granted_seq_reg;

  always_ff @(posedge clk) begin
    if (rep_valid && rep_ready) begin
      take_seq_reg <= rep_seq;
    end
    if (stage_valid_reg) begin
      staged_seq_reg[stage_slot_reg] <= take_seq_reg;
    end
    granted_seq_reg <= staged_seq_reg;
  end

  a_copied_seq :
  assert property (copied_valid |-> copied_seq == granted_seq_reg[copied_slot])
  else $error("%m: slot %0d reported with sequence bit %0d", copied_slot, copied_seq);

endmodule

// ----------------------------------------------------------------------------
// Work port: slot queue bound and source choice
// ----------------------------------------------------------------------------

module kay_work_port_checker (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic late_valid_reg,
    input logic bypass,
    input logic queue_in_ready,
    input logic group_load,
    input logic group_valid_reg,
    input logic pick_group,
    input logic take_fetch,
    input logic out_open
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // One entry per slot, so the queue never refuses
  a_queue_room :
  assert property (late_valid_reg |-> queue_in_ready)
  else $error("%m: slot item dropped on a full queue");

  a_group_free :
  assert property (group_load |-> !group_valid_reg)
  else $error("%m: group item loaded over a held one");

  a_one_source :
  assert property ($onehot0({pick_group, take_fetch, bypass}))
  else $error("%m: two sources loaded the work item");

  a_load_open :
  assert property (pick_group || take_fetch || bypass |-> out_open)
  else $error("%m: work item loaded while the held one waits");

endmodule

bind kay_replicator kay_replicator_checker #(
    .PORTS      (PORTS),
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS),
    .MASK_W     (MASK_W)
) u_replicator_checker (.*);

bind kay_work_port kay_work_port_checker u_work_port_checker (.*);
