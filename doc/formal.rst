=========================
Kayes-INR Formal Proofs
=========================

1. Method
=========

The properties that random simulation reaches least often are proved with SymbiYosys at small sizes.
Each proof has a harness in ``dv/formal`` that instantiates one unit, drives its inputs freely within the assumptions of section 3, and binds the unit's property checker.
The same checker is bound in simulation, so every property is also a concurrent assertion that runs in the simulator (section 5).
In the proof a property is one expression checked every cycle after reset, and helper registers in the checker carry the history that a multi-cycle sequence would express.
Sequences over several cycles are kept for simulation only, next to the single-cycle form of the same rule.

Designs are read with the ``read_slang`` front end of Yosys.
``make formal`` runs every job of ``dv/formal/formal.mk`` in parallel under ``build/formal``, one SymbiYosys task per unit and size.
A job counts only when SymbiYosys ends with PASS, and a failure, an error, a time-out (1,500 s for the ``kay_completion`` jobs and the accumulator bank proof, 1,200 s for the counter jobs and the uplink jobs, 600 s for the replicator jobs, the arbiter, the FIFO and the group marks, and 840 s for the others) or an unknown result fails the target.

Three engines are used.
Unbounded proofs of small units use ``abc pdr``.
The completion unit, the per-group counters and the work port are proved unbounded by k-induction with ``smtbmc``, with helper invariants in their harnesses (sections 2.4, 2.6 and 2.7).
The completion unit and the work port use Bitwuzla, which took about a quarter of the CPU time of Yices on the completion induction at SLOTS = 8 and on the work port inductions.
The counters use Yices, since Bitwuzla took as long there and Boolector longer.
Bounded proofs use ``abc bmc3``, which reached the stated depths several times faster than ``smtbmc`` with Yices, Bitwuzla or Boolector on most harnesses.
The exception is the tree-mode run of the completion harness (``kay_completion.tree``), where ``smtbmc`` with Bitwuzla takes half the CPU time of ``abc bmc3``.
On the tree-state proof of section 2.9 the two took the same time.
In place of the default solver of ``bmc3``, Glucose was no faster on the accumulator bank and CaDiCaL was slower.
A bounded proof of depth N shows that no assertion fails in the first N cycles after reset, reset included, for every input sequence that meets the assumptions.
Each bounded harness also has a cover task, run with ``smtbmc``, that must reach named events within the proof depth, so that the assumptions are known not to exclude them.
The completion and uplink cover tasks use Bitwuzla and the others Yices.
Its traces are written by simulating the witness (``vcd_sim``), because reading every signal back from Bitwuzla took longer than the search itself.
A cover task shows only that the events are reached under the assumptions, and the assertions are left to the other tasks.

2. Properties and results
=========================

2.1 Round-robin arbiter
-----------------------

``kay_rr_arb`` is proved unbounded with ``abc pdr`` at N = 2, 3, 4 and 8, with reset free to return in any cycle.
Its properties are listed in the following table.

======================  ===========================================================================
Property                Statement
======================  ===========================================================================
``a_grant_onehot``      At most one grant bit is set
``a_grant_requested``   Only a requester is granted
``a_grant_any``         A grant is given whenever some requester asks
``a_progress``          A requester held high is granted by its N-th cycle of ``advance``
======================  ===========================================================================

The progress bound is tight: the same proof with N - 1 in place of N fails.

2.2 FIFO
--------

``kay_fifo`` is proved unbounded with ``abc pdr`` at WIDTH = 4 and DEPTH = 1 to 5, with reset free to return in any cycle.
One pushed word, chosen freely by the solver, is followed with the number of words ahead of it.
The properties are listed in the following table.

======================  ===========================================================================
Property                Statement
======================  ===========================================================================
``a_count_matches``     ``count`` equals pushes minus pops
``a_ready_matches``     ``in_ready`` is low exactly when DEPTH words are held
``a_valid_matches``     ``out_valid`` is high exactly when a word is held
``a_tracked_inside``    The followed word stays inside the FIFO until it is popped
``a_tracked_order``     The followed word leaves with its own data when every older word has left
``a_head_held``         A head that is not taken stays valid and unchanged
======================  ===========================================================================

Because the followed word is any word, the last two properties prove order and the absence of loss and duplication.

2.3 Chunk tracker
-----------------

``kay_chunk_tracker`` with ``kay_tracker_slots``, ``kay_tracker_groups`` and ``kay_tracker_decide`` is proved bounded with ``abc bmc3`` at PORTS = 2, MAX_MEMBERS = 8 and SLOTS = 2 (depth 20) and SLOTS = 4 (depth 16).
The decision pipeline is four cycles deep, so these depths cover an allocation, its last member, its free and the next allocation of the same slot, with events in flight at every stage.
The properties are listed in the following table.

=========================  ==================================================================================
Property                   Statement
=========================  ==================================================================================
``a_cam_exclusive``        No two valid CAM entries hold the same group and chunk
``a_cam_held``             A valid CAM entry is on a slot in use
``a_alloc_with_accept``    An allocation comes with the accepting decision of the same slot and number
``a_accept_once``          A hit is accepted only for the slot's current allocation, and a rank at most once
``a_accept_key``           A hit is accepted only for the group and chunk that the slot holds
``a_release_once``         A slot is released only by a free of its current allocation, once
``a_slots_match``          The slots in use are those allocated and not yet released
``a_group_count``          Each group's slot count equals its slots in use, and a free group holds none
``a_quota``                An allocation never takes a group past the quota of the allocating descriptor
``a_within_quota``         A group never holds more slots than its quota
``a_decision_taken``       A decision for a port follows a descriptor taken from it
``a_decision_order``       The decisions of one port follow the port's arrival order
``a_decision_latency``     Every taken descriptor is decided within four cycles
``a_pair_even``            An exact chunk is allocated an even slot
``a_reserved_unwritten``   No commit writes the odd slot of a pair while its exact chunk holds it, so the slot
                           is never allocated, freed, aborted or accepted into by itself
``a_reserved_unnamed``     No decision names the odd slot of a pair while its exact chunk holds it
``a_pair_whole``           An exact chunk's even slot and its reserved odd slot are in use together
``a_reserved_out_of_cam``  A reserved odd slot is never a valid CAM entry
``a_reserved_unmatched``   A reserved odd slot never matches a descriptor's key
``a_gather_full``          The allocation of an all-gather chunk is also its last member
``a_gather_once``          An all-gather allocation accepts exactly one contribution until its free
``a_fault_no_change``      A fault decision follows a commit that wrote no slot and no group, and neither
                           allocates, completes nor accepts
``a_hold_from_waiting``    The parent's result is taken only into a waiting slot
``a_holding_kept``         A slot holding the parent's result is written only by its free, so no abort takes it
``a_retained_kept``        A retained slot is written only by its free
=========================  ==================================================================================

``a_within_quota`` is stated in the harness, where the quota of each group is fixed.
The others are in the bound checkers.
For ``a_gather_once`` the checker counts, per slot, the contributions accepted since the allocation, and the count of an all-gather allocation must stay one until the free.
The harness gives an all-gather descriptor the owner's bit as its member bitmap, as the ingress does (section 3).
Each chunk's owner is a fixed member chosen by the solver rather than the chunk number modulo the member count, and only the owner's rank reaches the tracker for an all-gather chunk, since the ingress drops the others.
Any descriptor may carry a fault reason, whatever its collective and opcode, which is more than the ingress sends, so ``a_fault_no_change`` is shown for every kind of descriptor.
The cover task reaches a freed group in cycle 7, a duplicate in cycle 8, an applied abort in cycle 13 and a second allocation of one slot in cycle 13.
It also reaches an exact chunk on a pair whose even slot was used before in cycle 13, and an ordinary chunk on the odd slot of a pair that an exact chunk held in cycle 14.
It reaches an all-gather allocation in cycle 7, and a late all-gather copy and a fault decision on a chunk that holds a slot in cycle 8.
The descriptors' exact bit is a free input, so every property covers exact and ordinary chunks, and ``a_group_count`` and ``a_quota`` count an exact chunk's two slots.
The same proof without the bypass that lets a descriptor hit the slot written by the previous decision fails on ``a_cam_exclusive``.

The same jobs prove the port bits of the second tree (microarchitecture document, section 12.3) with the checker ``kay_tracker_links_props``, which is bound to ``kay_chunk_tracker``.
It follows every child engine's contribution and every LOAD that the tracker takes for the four cycles to its decision, and keeps a reference word per group from these events alone.
A LOAD clears the reference, and a contribution of a child engine decided against the group's current context sets its port's bit and generation, unless its generation is exactly one behind the stored one.
The properties are listed in the following table.

=======================  ==================================================================================
Property                 Statement
=======================  ==================================================================================
``a_port_bit_write``     A port-bit word is written exactly when a LOAD, or a child engine's contribution to
                         a group that the tracker knows, is decided
``a_port_bit_group``     The word is written for the group of that event
``a_port_bit_loaded``    A child engine's contribution writes the word only of a group loaded since reset
``a_port_bit_word``      The bits and generations written equal the reference
``a_port_bit_stale``     A contribution exactly one generation behind writes the word unchanged
=======================  ==================================================================================

The harness drives the arrival link, the port p (below PORTS), the link generation and the held flag of every descriptor freely, and ``link_current`` as well.
The cover task reaches a bit moved to the second port and a stale contribution that leaves the word as it was in cycle 7, a bit moved back to the first port and writes of one group in two cycles in a row in cycle 8, and a generation that wraps from 3 to 0 in cycle 9.

2.4 Completion
--------------

``kay_completion`` is proved unbounded at PORTS = 2, LANES = 32 and SLOTS = 2, 4 and 8, with chunks of up to 16 rows, by k-induction of depth 4 with ``smtbmc`` and Bitwuzla.
The harness keeps the allocation shadow of the checker one cycle late, because the unit registers its inputs, and asserts that each slot's state, allocation number, lane count, row maps and drain counter match it.
It also asserts that a slot waiting for or sent to the replicator meets the condition of its request kind, that the requests in flight match their slots, and that a forced abort request comes only from a poisoned full slot.
In the flat runs it asserts as well that the sequence bit that the unit keeps for each slot is that of the slot's request in flight or of its last request, and that no partial is voided or owes copies.
These helper assertions are proved together with the properties.
The cover task reaches a complete chunk at the replicator in cycle 8 and the first abort in cycle 26, and its depth is 29.
The drain of 15 cycles is the release 1.2 drain of 12 and the three conversion stages of the banks, which every result write now passes.
The properties are listed in the following table.

========================  ================================================================================
Property                  Statement
========================  ================================================================================
``a_rep_current``         A replication request names a live allocation and waits for the copies of the
                          slot's last request, unless it is a result or abort that passes a voided
                          partial. Only replays follow a result, and no request follows an abort
``a_rep_seq``             The sequence bit of a request differs from that of the slot's request before it
``a_void_partial``        No partial is picked for a slot whose partials the parent's result has voided
``a_free_current``        A free names a live allocation after its result or abort, once, while no
                          request of the slot waits for its copied report, and its completed flag is set
                          exactly when the slot was not aborted
``a_free_owed``           No free is requested while a voided partial of the slot owes copies that the
                          replicator set aside (``partial_owed``)
``a_complete_covered``    A chunk is reported complete only after its last member and when the row-done
                          map covers its rows
``a_abort_drained``       An abort goes to the replicator only when the slot's lane count is zero and
                          ``BANK_DRAIN`` (15) cycles have passed since the abort and the last retirement
``a_abreq_room``          The abort arbiter never picks a slot while two abort requests wait in the
                          output and skid registers
``a_abreq_order``         The abort request shown is the oldest waiting pick, so every pick leaves once,
                          in order, and the request holds while the tracker stalls it
========================  ================================================================================

The same harness with a drain of eight cycles fails a bounded run on ``a_abort_drained`` in cycle 19, and its induction does not pass.

The unit includes its uplink module, ``kay_completion_link``, in every completion job.
The flat runs allocate no slot with a second parent port, send the unit no LOAD or LINK and owe it no copies of a voided partial.
The tree run (``kay_completion.tree``) leaves the second parent port of each allocation, the held flag of each decision, the rank bitmap of each abort and the LOAD and LINK commands free, so its properties hold for second-tree slots as well.
It also leaves free, within the assumptions of section 3, the cycles in which the parent's result voids a waiting slot's partials and in which the copies of a voided partial are reported or set aside.

2.5 Accumulator bank
--------------------

``kay_acc_bank`` is proved bounded with ``abc bmc3`` at PORTS = 2, LANES = 1 and SLOTS = 2 (16 bank rows), with up to four members, to depth 20.
The adder is replaced by the integer stand-in of section 4, so that a row's sum can be written down.
The properties are listed in the following table.

=====================  ==============================================================================
Property               Statement
=====================  ==============================================================================
``a_operand_first``    The first op of a row after its allocation adds -0
``a_operand_chain``    Every later op adds the sum of the previous op to the same row, whether it is
                       forwarded from the write, correction or raw-word stage, the history register,
                       or read from the array
``a_running_sum``      Every op writes the sum of all ops to its row since the allocation, its own
                       included, so each older op is in its operand exactly once
=====================  ==============================================================================

``a_running_sum`` is stated in the harness, because it holds only with the stand-in adder.
The cover task reaches, by cycle 12, later ops that take their operand from each forwarding source and from the array.
The same proof without the history register fails on ``a_operand_chain``.

2.6 Per-group counters
----------------------

``kay_stats`` with ``kay_stats_group`` and ``kay_stats_rmw`` is proved unbounded at PORTS = 2 with the group memory cut to two entries, by k-induction of depth 5 with ``smtbmc`` and Yices.
One group, chosen freely by the solver, is followed with a reference count of each of its eight counters, formed from the unit's inputs by the counter definitions of interface section 9.4 and saturating at 2^32 - 1.
Decisions, group events and drops of both groups may come in every cycle, and a clear and a host read may come in any cycle.
A host read in cycle t returns the counts of the events of cycles up to t - 2, after every clear up to cycle t - 1, and an event in the cycle of a clear counts from zero.
Because the induction starts from any state that meets the helper invariants, counts next to 2^32 - 1 are covered, although no run from reset reaches them within the proof.

The harness keeps, for each of the three counter pipelines, a shadow of the followed group's counts formed from the pipeline's own inputs.
It asserts that the value the pipeline holds for the group (the word in its write stage, else the array word once written since the clear) equals the shadow, that the event copy and the host copy of the array agree, that the shadows of the decision and group-event counters equal the reference counts one cycle late, and that the drops taken since the clear equal the drops counted plus those held in the queues that are not stale.
These helper assertions are proved together with the properties.

The drop holding queues are proved unbounded with ``abc pdr`` on ``kay_stats_group`` alone, at PORTS = 2.
One drop of one port, both chosen freely, is followed through its queue.
The properties are listed in the following table.

=====================  ==================================================================================
Property               Statement
=====================  ==================================================================================
``a_read_count``       A read of the followed group returns its reference count. A fault count lies
                       between the count with the drops taken at least 4 x PORTS + 2 cycles before the
                       read and the count with every drop taken since the clear
``a_drop_held``        The followed drop stays in its queue until it is popped
``a_drop_latency``     The followed drop is popped within 4 x PORTS cycles of its take
``a_drop_group``       It leaves with its own group
``a_drop_stale``       It leaves marked stale exactly when a clear came after its take
``a_drop_counted``     It is counted in the next cycle, for its group, unless it is stale or a clear
                       came in the cycle of its pop
=====================  ==================================================================================

The proof takes the decisions alone as the lower bound of the fault count, because the bound with drops needs the age of every held drop, which the induction does not find.
The drops are shown counted by the held-drop assertion of the harness together with the drop properties, and the simulation checks the full bound.

2.7 Work port
-------------

``kay_work_port`` is proved unbounded by k-induction of depth 2 with ``smtbmc`` and Bitwuzla, at SLOTS = 4, MAX_MEMBERS = 2 and COMMON_W = 3.
The harness holds the slot table, written at the push and read by a granted fetch with the data in the next cycle (any value in other cycles), and pushes a slot again only after its item was taken.
One slot number, chosen freely, is followed from its push to the take of its item, and group items are followed oldest first.
The properties are listed in the following table.

=======================  ================================================================================
Property                 Statement
=======================  ================================================================================
``a_queue_once``         The followed slot is never written into the queue while it is still queued
``a_slot_taken_once``    A slot item is taken only for a push that has not yet been served
``a_slot_item``          It carries the masks, held flag and partial bit of its push, and the fields of
                         its push unless it is a partial
``a_slot_order``         Slot items are taken in push order
``a_group_taken_once``   A group item is taken only for a load not yet served, and at most two wait
``a_group_item``         It carries the fields and members of its load, and no children, held flag or
                         partial bit
``a_group_turn``         A group item is taken no later than the third item after its load
=======================  ================================================================================

The harness adds helper assertions, proved together with the properties, that make them inductive.
They state that the queue's count and pointers agree, that every slot held in the push register, the queue, the fetch register or the work register was pushed and not yet taken and is held in one place only, and that the followed slot has exactly ``ahead_reg`` slot items ahead of it.
They also tie the fields kept for the followed slot and for each group item to the slot table, the mask RAM and the unit's registers, and bound the takes that can still pass a waiting group item by the work register and ``prefer_group_reg``.
``a_slot_item`` leaves out the fields of a partial, because in the engine the shared slot table may already hold the fields of the request that passed a voided partial when that partial is fetched.
The harness's slot table is written by this port alone, so its helper assertions hold a partial item to the fields of its push as well.
The induction closes at depth 2 and fails at depth 1, while unbounded ``abc pdr`` without these helpers did not converge on ``a_slot_order`` within 10 minutes.

The queue level is proved by a second induction of depth 2 (``level``) with the same helper assertions, in which the slot table grants a waiting fetch within two cycles and the egress may hold its item for any time.
The queue then never holds more than SLOTS - 1 slots, because the fetch register takes the head before a slot that leaves the work register can be pushed and queued again.
A cover run (``level_reach``) reaches SLOTS - 1 in cycle 7, with the fourth slot in the work register.
In the engine the slot table grants a waiting fetch within PORTS cycles, and a slot comes back only after a new chunk has been allocated to it and completed, which takes many times longer.
The request that passes a voided partial is pushed to other ports than the partial, because LOAD keeps members and children off the parent ports.
Simulation checks the bound as ``a_queue_room`` in the bound checker.

Service is proved by a bounded run of depth 15 (``live``), in which the egress takes a waiting item and the slot table grants a waiting fetch within two cycles.
The harness then asserts that while a slot or a group item is in the port, an item is taken at least every six cycles.
Together with ``a_slot_order`` and ``a_group_turn`` this bounds the wait of every item.

2.8 Group marks
---------------

``kay_work_marks`` is proved unbounded with ``abc pdr`` at PORTS = 2 with 16 groups, which is one block of the candidate search, in both modes of the replicator.
In serve mode (busy marks) a serve clears the mark, and in release mode (status marks) the harness holds the lock of the replicator, so that a port serves again only after the release of its group.
One port and group, chosen freely, are followed with a flag that a request sets and the serve, or in release mode the release, clears, and a LOAD clears it first.
The properties are listed in the following table.

==================  ==========================================================================
Property            Statement
==================  ==========================================================================
``a_cand_marked``   An offered candidate is marked
``a_mark_owed``     The followed mark equals the flag
``a_serve_owed``    The followed group is served only while the flag is set
==================  ==========================================================================

A mark is therefore served once for each request that is not merged with an earlier one, and never after its LOAD.

Service is proved unbounded with ``abc pdr`` in two further runs, ``serve_live`` and ``release_live``, under the service assumptions of section 3.
While the followed mark is owed, its port's pointer must move, by a serve or past a dropped candidate, within STEP_WAIT cycles of the request or of the previous move, and fewer than MARK_STEPS moves may come before the mark is served, or in release mode released.
Each move takes the pointer past a candidate at or after it, so a mark is passed over at most once for every other group.
The mark is therefore served no later than MARK_STEPS x STEP_WAIT cycles after its request.
The bounds are listed in the following table.

============  ==========  ==========  ==============
Mode          STEP_WAIT   MARK_STEPS  Service bound
============  ==========  ==========  ==============
Serve         8           16          128 cycles
Release       10          18          180 cycles
============  ==========  ==========  ==============

In serve mode STEP_WAIT is the serve wait of section 3 plus the two cycles in which the candidate after a move is searched and registered, and in release mode it is the serve wait plus the four cycles of the release, which cover the search.
Each STEP_WAIT and MARK_STEPS is the smallest that passes, and one less fails.
The bounds hold for one block of 16 groups, and the same argument gives 256 x 8 = 2,048 cycles in serve mode at 256 groups, which is not proved.
The service bound itself is the product of the two proved bounds and is not shown to be reached.

The search moves the pointer past a candidate that a LOAD or a release dropped, as it does after a serve, and it does not offer, or move past, a candidate found in the cycle of a move, since that candidate was searched from the old pointer.
Before this change a dropped candidate left the pointer where it was.
A bounded run of the serve harness on the earlier search finds the pointer held for 30 cycles by LOADs six cycles apart, each of which drops the candidate after five ready cycles, a pattern that can repeat without end.

2.9 Completion tree states
--------------------------

The per-slot tree phases of ``kay_completion_tree`` are proved bounded with ``abc bmc3`` to depth 20, inside the whole completion unit with the tree harness of section 2.4 at SLOTS = 2.
The checker ``kay_completion_tree_props`` is bound to ``kay_completion_tree`` and reads its ports only.
Its properties are listed in the following table.

=======================  =================================================================================
Property                 Statement
=======================  =================================================================================
``a_waiting_leaves``     A waiting slot leaves only to holding on an accepted parent result, or on
                         the tracker's abort
``a_holding_leaves``     A holding slot leaves only when the result's rows are written
``a_result_holds``       An accepted parent result takes a waiting slot to holding and clears its tree
                         error, so it wins over a local abort already asked, unless the tracker's abort
                         arrives in the same cycle
``a_retained_leaves``    A retained slot leaves only at its free, when no child is pending or the
                         retry limit was reached
``a_tree_entered``       A slot becomes waiting or retained only at the pick of its result request
``a_holding_entered``    A slot becomes holding only from waiting on an accepted parent result
``a_pending_ack``        A child's pending bit clears only on that child's acknowledgement, or at a new
                         allocation
``a_resend_cause``       A waiting or retained slot is picked again only after a parent NACK, a replay
                         request, a timer expiry of the slot, or a scanner visit that found its last
                         partial on the other uplink, since its last pick
=======================  =================================================================================

2.10 Replicator owner items
---------------------------

``kay_replicator`` with its work ports and group marks is proved bounded with ``abc bmc3`` at PORTS = 2, SLOTS = 2 and MAX_MEMBERS = 4 to depth 16, with its group arrays cut to 16 groups by ``dv/formal/kay_formal_groups16.svh``.
The checker ``kay_replicator_owner_props`` is bound to ``kay_replicator`` and keeps its own copy of the collective, port members, children and ALT_PORTS that each LOAD writes, and of the last port-bit word of each group.
One slot number, chosen freely by the solver, is followed from the request that takes it, with the request's kind and owner and the group's context in that cycle.
A LOAD in the cycle of the request leaves the request with the old context, as the mask read does, while a port-bit word written in that cycle already applies, as it is forwarded.
A request is followed only when its group has been loaded and has had a port-bit word since reset.
The checker expects the owner alone as the receiver of a reduce-scatter result or an all-gather abort, and every member and child of the group for every other result or abort.
It expects each receiver on the port that holds it, or on that port's second port when the second port is enabled and the port bit is set.
An abort item must carry the held flag exactly when it reaches the child engine of a port with an enabled second port and that child is in the request's rank bitmap.
An item with the partial bit is a partial whatever kind it shows, because a voided partial fetched after the request that passed it shows that request's fields, and the properties leave it out.
The properties are listed in the following table.

==========================  ==================================================================================
Property                    Statement
==========================  ==================================================================================
``a_owner_push``            The followed result or abort is pushed to exactly the ports that receive one of its
                            receivers after the moves to second ports
``a_scatter_owner_port``    A reduce-scatter result item of the followed slot is offered only on the owner's
                            port, with the owner as its one member or child
``a_item_receivers``        Every result or abort item of the followed slot is offered on a port with a
                            receiver, names exactly the receivers of that port as members and children, and
                            carries the group's collective and the expected held flag
==========================  ==================================================================================

The harness leaves the owner free, so it need not be the chunk number modulo the member count or even a member, and the member bitmap, role and children are free as well, so the proof covers more contexts than LOAD admits.
Second ports are given only as LOAD admits them (section 3), and the rank bitmap and the port-bit words are free.
A request staged for a slot has no receiver on a port that still owes a copy of that slot, as LOAD keeps members and children off the parent ports, so a request that passes a voided partial never meets it in a port.
The egress takes or holds items freely, and reset may return in any cycle.
Status requests are tied off, because they only add group items, which the busy marks of the decision input bring as well.
No property follows the group items, so the busy mark that an uncredited fault decision sets is checked only in simulation, by ``a_fault_defer`` in the bound checker.
The harness also asserts that a slot never owes one port the copies of two requests, that ``partial_owed`` is set exactly for the slots with copies set aside, and that the error of a copy set aside never reaches the slot's copied report.
The cover task (``owner_reach``, ``smtbmc`` with Yices, depth 16) reaches a reduce-scatter result of the followed slot that port 0 fetches from its queue in cycle 6, so the depth covers an item that waits in a queue as well as one that goes straight to the work register.
It also reaches an abort of the followed slot that moved to port 1 and is offered there with the held flag, in cycle 4.
It reaches a request staged while a partial of its slot still owes a copy in cycle 3, and the take of a copy set aside in cycle 4.
Replays are not followed, so their copy on both ports of a child engine is checked only in simulation, by ``a_replay_both`` in the bound checker.
The checker is also bound in simulation through ``dv/formal/work_props.f``, where the followed slot is picked at random in reset.

2.11 Uplink decisions
---------------------

``kay_completion_link`` is proved bounded with ``abc bmc3`` to depth 24 at SLOTS = 2 and GROUPS = 4.
The harness drives allocations, the slots' requests and link bits, and LOAD and LINK commands freely, with slots and groups inside the build.
It starts the cycle count at any value, so that the proof meets the era changes of the time of a group's last change (microarchitecture document, section 12.4.2).
The checker ``kay_completion_link_props`` is bound to ``kay_completion_link`` and counts, for each group, the cycles since its last toggle, LINK or LOAD, saturating at 2^25 - 1.
A group is in its hold-off while a toggle or LINK since its LOAD is fewer than PTIMEOUT.timeout cycles old, PTIMEOUT.timeout being that of the slot whose request is decided.
The properties are listed in the following table.

===========================  ==================================================================================
Property                     Statement
===========================  ==================================================================================
``a_toggle_holdoff``         No toggle is decided while the group is in its hold-off
``a_toggle_after_holdoff``   A slot's request whose last send was on the current uplink toggles the group when
                             the group has had no toggle or LINK since its LOAD, or when the last one is out of
                             the hold-off and at least three cycles old
``a_group_step``             A toggle or LINK of a group flips its uplink and adds one to its generation, a
                             LOAD clears both, and no other cycle changes them
===========================  ==================================================================================

The floor of three cycles in ``a_toggle_after_holdoff`` follows from the registers of the two latest changes, which keep a group in its hold-off for at least two cycles.
The parent timeout is free, so a hold-off of any length is shown not to end early, while one that ends within the depth is reached only for short timeouts.
The clearing of an era's bits, which comes 2^24 cycles or more after a change, lies beyond the depth.
The cover task (``reach``, ``smtbmc`` with Bitwuzla, depth 16) reaches two toggles of one group and a decision that follows a toggle across an era change, both in cycle 9.
The checker is also bound in simulation through ``dv/formal/tree_props.f``.

2.12 Results
------------

Each job was run alone on one core by ``make formal FORMAL_JOBS=<job> JOBS=1`` under ``taskset`` and ``/usr/bin/time``, while other work shared the core.
The jobs of the uplink unit, the chunk tracker and the replicator were measured on commit ``93913fb``, with the second tree, while other work kept the load average of the 8-core machine between 13 and 27.
The jobs of the per-group counters and the completion unit, whose harnesses or RTL changed in release 1.4, were measured on commit ``b553b87``, while the load average was between 40 and 53.
Their harnesses, and the work port's, have since taken the second tree's ports and the completion unit its uplink module, and these jobs have not been measured again.
The jobs of the completion unit, the completion tree states, the replicator and the work port have not been measured in this table with the harnesses and properties of voided partials.
In the CI command on commit ``6f02564``, with eight jobs at a time on eight cores, every job passed, and ``make formal`` printed wall times of 48 s for ``kay_completion.tree``, 49 s for ``kay_completion_tree.slots2``, 52 s for ``kay_completion.reach``, 111 s for ``kay_replicator.owner`` and at most 18 s for each other job of these units.
The other jobs were measured earlier, on the commit that last changed their settings (``85b08e8`` for the accumulator bank proof and ``98935b7`` for the work port inductions) or on commit ``1fdad36``, whose settings for them are the same.
The results are listed in the following table in the order of ``FORMAL_JOBS``, which was set longest first from the earlier measurements.
Time is the wall-clock time that the make rule prints, and CPU is the user and system time of the make command, the solvers included.
Because the core was shared, the wall-clock time is up to two and a half times the CPU time, and the CPU time is the figure to compare within one set of measurements.

===============================  ===============  ===========  ======  ========  =======  ===========
Job                              Engine           Kind         Result  Time (s)  CPU (s)  Memory (MB)
===============================  ===============  ===========  ======  ========  =======  ===========
``kay_acc_bank.lanes1``          abc bmc3         depth 20     PASS         917      376          185
``kay_work_marks.release_live``  abc pdr          unbounded    PASS         176      108          175
``kay_completion_tree.slots2``   abc bmc3         depth 20     PASS         353      276           75
``kay_completion.reach``         smtbmc Bitwuzla  cover 29     PASS         162      128          167
``kay_work_marks.serve_live``    abc pdr          unbounded    PASS         149       74          156
``kay_stats.counts``             smtbmc Yices     induction 5  PASS         158      125          113
``kay_chunk_tracker.slots4``     abc bmc3         depth 16     PASS         194      190          111
``kay_completion.tree``          smtbmc Bitwuzla  depth 20     PASS         175      136          127
``kay_chunk_tracker.slots2``     abc bmc3         depth 20     PASS         205      191           95
``kay_chunk_tracker.reach``      smtbmc Yices     cover 16     PASS          79       77           53
``kay_completion.slots8``        smtbmc Bitwuzla  induction 4  PASS          32       26           98
``kay_replicator.owner``         abc bmc3         depth 16     PASS         175      166           98
``kay_completion_link.holdoff``  abc bmc3         depth 24     PASS         102       99           54
``kay_acc_bank.reach``           smtbmc Yices     cover 18     PASS          40       19           67
``kay_completion.slots4``        smtbmc Bitwuzla  induction 4  PASS          14       12           68
``kay_completion.slots2``        smtbmc Bitwuzla  induction 4  PASS           8        7           54
``kay_work_port.live``           abc bmc3         depth 15     PASS           7        7           39
``kay_stats.drops``              abc pdr          unbounded    PASS           7        6           63
``kay_work_port.level``          smtbmc Bitwuzla  induction 2  PASS           6        3           42
``kay_work_port.induct``         smtbmc Bitwuzla  induction 2  PASS           6        3           43
``kay_fifo.d5``                  abc pdr          unbounded    PASS           3        2           56
``kay_fifo.d4``                  abc pdr          unbounded    PASS           3        1           45
``kay_work_marks.release``       abc pdr          unbounded    PASS           2        1           41
``kay_work_marks.serve``         abc pdr          unbounded    PASS           2        1           41
``kay_work_port.level_reach``    smtbmc Yices     cover 15     PASS           2        1           39
``kay_replicator.owner_reach``   smtbmc Yices     cover 16     PASS           4        4           50
``kay_completion_link.reach``    smtbmc Bitwuzla  cover 16     PASS           3        3           39
``kay_rr_arb.n8``                abc pdr          unbounded    PASS           2        1           38
``kay_fifo.d3``                  abc pdr          unbounded    PASS           2        1           38
``kay_fifo.d2``                  abc pdr          unbounded    PASS           2        1           38
``kay_rr_arb.n4``                abc pdr          unbounded    PASS           2        1           37
``kay_rr_arb.n2``                abc pdr          unbounded    PASS           2        1           37
``kay_rr_arb.n3``                abc pdr          unbounded    PASS           1        1           37
``kay_fifo.d1``                  abc pdr          unbounded    PASS           1        1           38
===============================  ===============  ===========  ======  ========  =======  ===========

The release 1.4 figures were taken under a heavier load than the earlier ones.
Each completion job used the memory of its earlier run to within a megabyte, yet ``kay_completion_tree.slots2`` took 276 s of CPU time against 86 s before and ``kay_completion.tree`` 136 s against 61 s, so the two sets of figures compare only roughly.
With the second tree, and under a lighter load, the two bounded chunk tracker proofs took about three times their CPU time on commit ``b553b87`` and the replicator proof about six times.
The 34 jobs take 2,049 s of CPU time in all by this table, which mixes three sets.
The 30 jobs of commit ``1fdad36`` took 1,381 s with that commit's settings, measured the same way, and 1,107 s with the settings that followed it, before release 1.4.
The settings of commit ``1fdad36`` ran the completion and work port inductions and the completion cover task with Yices and the tree-mode completion run with ``abc bmc3``, and they ran the accumulator bank proof only to depth 18, short of the depth of section 2.5.
A full run by ``make formal JOBS=2`` under ``taskset`` on two cores that other work shared, on commit ``ffaf6a6``, passed all 30 jobs in 790 s of wall-clock time and 1,069 s of CPU time.

The proofs in the following table fail on a fault planted in a copy of the RTL.
The work port row was run on commit ``e22b0c0`` and the others on ``22f2f81``.

==============================  ===================================================  ==============================
Job                             Planted fault                                        Failure
==============================  ===================================================  ==============================
``kay_stats.counts``            ``kay_stats_rmw``: no forwarding from stage S3       Stored-value helper assertion,
                                                                                     cycle 6 of a bounded run, and
                                                                                     the induction
``kay_stats.drops``             ``kay_stats_group``: the stale count at a clear      ``a_drop_stale``, cycle 4
                                includes the drop popped in that cycle
``kay_work_port.induct``        ``kay_work_port``: a push bypasses a non-empty       The induction, and the helper
                                queue                                                on the items ahead of the
                                                                                     followed slot in cycle 5 of a
                                                                                     base case of depth 8
``kay_work_marks.serve``        ``kay_work_marks``: a candidate is offered in the    ``a_cand_marked``
                                cycle after its serve
``kay_work_marks.release``      ``kay_work_marks``: a candidate is offered in the    ``a_cand_marked``,
                                cycle after its release                              ``a_serve_owed``
``kay_completion_tree.slots2``  ``kay_completion_tree``: an acknowledgement          ``a_pending_ack``, cycle 5
                                clears the child's bit in every slot
==============================  ===================================================  ==============================

The tracker harness drives every opcode, group roles, children and phase events, and connects ``desc_credited``, which an earlier harness left open.
``kay_completion.tree`` is a bounded run of the completion harness with tree groups (leaf, intermediate and root with children), which checks the free after the copies of a slot's last request and after the copies that a voided partial owes, the completed flag of the free, and the requests that pass a voided partial.
The ``kay_completion`` jobs and the accumulator bank proof have a time-out of 1,500 s, because a loaded machine can stretch their wall-clock time to several times the CPU time.

Apart from the mark search of section 2.8, no proof found a fault in the RTL.

3. Assumptions
==============

Every harness holds reset in the first cycle.
The arbiter and FIFO harnesses leave every input free after it, and the counter, work port, mark and replicator harnesses let reset return in any cycle.
The other harnesses constrain the inputs to what the neighbouring units can send, as listed in the following table.

==================  ================================================================================
Harness             Assumptions
==================  ================================================================================
Chunk tracker       Every valid is held with its fields until ready.
                    Groups 0 and 1 only, each with a fixed non-empty member bitmap and a quota of 1
                    to SLOTS. Chunks, counts, generations and window bases 0 to 3. Opcode
                    contribution, and ranks inside the member bitmap. Each group has a fixed
                    collective other than 3, and each chunk a fixed owner among the members. An
                    all-gather group is a root without children, its descriptors carry the owner's
                    bit as the member bitmap and no exact flag. The fault reason is 0 to
                    ``KAY_RSN_KEEP``. The port p of a link field is below PORTS. A free names the
                    current allocation of a slot whose last member arrived or that was aborted, or
                    the allocation before it. An abort request names either of those two
                    allocations. Repeated frees and aborts are allowed.
Completion          Allocations, accepts, last members and aborts follow the tracker. A slot is
                    allocated again only after its replication was taken, with the next allocation
                    number. Accepts and the last member come with a decision. An abort answers an
                    abort request of the unit, and reaches a full slot only when that request was
                    forced. No slot is allocated while an abort request for it waits, in the
                    output or the skid register, since the tracker takes one within a few cycles.
                    A lane retires no more packets than were accepted. A row ends once, in the bank
                    that holds it, after the last member. Poison names a live allocation. Copies
                    are reported only for a request at the replicator, with its sequence bit, or
                    with the other bit for a voided partial that a later request passed and that
                    is not yet reported. Copies owed aside (``partial_owed``) appear only for such
                    a partial. The flat runs allocate no slot with a second parent port, send no
                    LOAD or LINK and owe no copies aside.
Accumulator bank    Ops of one row are at least three cycles apart and stop at the member count
                    (1 to 4) of their slot. A slot is allocated only eight cycles after its last op,
                    and its first op comes four cycles after the allocation. Op data is limited to
                    its low eight bits.
Per-group counters  Groups 0 and 1 only. Decisions carry only the outcomes of the tracker (0 to 5 and
                    8 to 14).
Work port           Slots 0 to SLOTS - 1. A slot is pushed again only after its item was taken. A
                    fetch is granted only while requested, and a group item is loaded only into a
                    free group register. In ``live`` the egress takes a waiting item and the table
                    grants a waiting fetch within two cycles. In ``level`` the table grants a
                    waiting fetch within two cycles.
Group marks         Groups 0 to 15. Only a ready candidate is served. In release mode no LOAD
                    clears a mark, a port serves again only after its release, and a release names
                    the group it served. In the service runs LOADs are at least six cycles apart,
                    a candidate that is ready for six cycles in a row while its port is not locked
                    is served in the sixth, and a locked port releases within four cycles.
Replicator          Requests name slots 0 to SLOTS - 1 and groups 0 to 15, with kind result, abort,
                    partial or replay. Each request of a slot inverts the slot's sequence bit, and
                    a slot is requested again only after the copied report that carries the bit of
                    its last request, except that a result or abort may follow a partial at once.
                    A staged request has no receiver on a port that still owes a copy of its slot.
                    LOADs name groups 0 to 15, parent ports below PORTS and a collective other than
                    3, with port masks that do not overlap. Decisions name a port below PORTS and
                    groups 0 to 15. A port reports a copy taken only for a slot item that it has
                    taken and not yet reported. No status request. A LOAD gives a second port only
                    to a port whose one rank is a child, onto another port below PORTS without
                    members, and never the same second port to two ports. Port-bit words name
                    groups 0 to 15.
Uplink decisions    Allocations name slots below SLOTS, and allocations and commands name groups
                    below GROUPS. The cycle count starts at any value.
==================  ================================================================================

The LOAD spacing of the mark harness is the least that the control unit can produce.
A LOAD writes the mask copy (``rep_wr_valid``) in the DECIDE state of the group table's command sequencer, which then passes ISSUE and WAIT, one cycle each when the tracker is ready and answers at once, and returns to IDLE, where ``CMD_STATUS.busy`` reads 0.
A write to CMD that takes effect while the sequencer is busy is refused, so the next LOAD starts in an idle cycle at the earliest.
Its address and data can be accepted on AXI4-Lite in the WAIT cycle, so the handshake adds no cycle, and the command then passes CHECK and SUM before its own DECIDE.
Two table writes are therefore at least six cycles apart.
The control unit's checker asserts this spacing on its ports (``a_load_spacing``), and every test that binds the checker runs it.
No test issues two LOADs as close as six cycles, so the spacing is derived from the sequencer and not reached in simulation.

4. Abstractions
===============

The following abstractions keep the proofs small.
Each one allows every behaviour of the part it replaces, except where noted.

The tracker's 256-entry group memory and status flops are cut to two entries by setting ``KAY_GROUPS`` to 2 in ``dv/formal/kay_formal_groups.svh``, together with the restriction to groups 0 and 1.
The same file cuts the per-group counter arrays to two groups, and ``dv/formal/kay_formal_groups16.svh`` cuts the group marks to 16 groups, the smallest space that the two-level search accepts.
The counters keep their 32 bits.

The work port harness stands in for the replicator's slot table and returns any value in a cycle that follows no grant.

The completion unit's timeout scanner is replaced by ``dv/formal/kay_completion_timer_free.sv``, in which any watched slot may expire in any cycle.
Its link check and time bound may likewise fire for any slot that they watch, an expiry may be marked as the busy delay or not, and its cycle count starts at any value.
The uplink proof cuts the unit's group arrays to four groups by its GROUPS parameter.

The accumulator bank's fp32 adder is replaced by ``dv/formal/kay_fp32_add_sum.sv``, a three-stage integer adder on bits 30 to 0.
It makes -0 add nothing, so a row's sum is the sum of its ops.
The forwarding and counting logic under proof is unchanged, but rounding is not covered.

5. Simulation runs
==================

The checkers are bound in the unit testbenches through the file lists in ``dv/formal``, and the test runner picks up the runs listed in the following table from ``dv/formal/formal.list``.

=========================  =================  ============================================================
Test                       Testbench          Checkers
=========================  =================  ============================================================
``props_primitives``       ``tb_primitives``  FIFO and arbiter
``props_tracker``          ``tb_tracker``     Arbiter, tracker slots, tracker, port bits and completion,
                                              default build
``props_tracker_reduced``  ``tb_tracker``     The same at PORTS = 2, LANES = 32, SLOTS = 8, MAX_MEMBERS = 8
``props_acc_bank``         ``tb_acc_bank``    Accumulator bank, default build
``props_acc_bank_small``   ``tb_acc_bank``    Accumulator bank at PORTS = 2, LANES = 32, SLOTS = 8
``props_stats``            ``tb_control``     Per-group counters and drop queues, default build
``props_stats_small``      ``tb_control``     The same at PORTS = 2, LANES = 32, SLOTS = 8, MAX_MEMBERS = 8
``props_work``             ``tb_egress``      Work ports, group marks and replicator owner items, default
                                              build
``props_work_small``       ``tb_egress``      The same at PORTS = 4, LANES = 32, SLOTS = 16, MAX_MEMBERS = 16
``props_tree``             ``tb_completion``  Completion tree states and uplink decisions, PORTS = 2,
                                              LANES = 32, SLOTS = 8
``props_tree_busy``        ``tb_completion``  The same with busy NACKs from the parent
``props_tree_default``     ``tb_completion``  The same in the default build
=========================  =================  ============================================================

With the RTL and checkers of commit ``06ff063``, ``props_work``, ``props_work_small``, the seven control unit tests with ``a_load_spacing``, the eight egress unit tests, ``top_work_full`` and ``top_load_marks`` pass.
In ``top_work_full`` the held port's queue reaches 10 of its 16 slots.

In simulation the followed FIFO word, tracker descriptor, drop, counter group, work slot and mark are picked at random, and the accumulator checker skips the operand of an op whose array word had an uncorrectable error, since that chunk is aborted.

6. Not proved
=============

The following are not proved and rest on simulation.

* Every tracker and accumulator bank property holds only to the stated depth.
  Unbounded ``abc pdr`` on the tracker did not converge within 25 minutes, and k-induction on the accumulator bank with helper invariants did not finish within 15 minutes.
  Unbounded ``abc pdr`` on the accumulator bank, run with ``sby`` as the ``lanes1`` task in prove mode on commit ``1fdad36``, had not converged when it was stopped after 470 s.
* The tracker is proved at two groups, chunk numbers 0 to 3 and PORTS = 2, so window wrap-around beyond those chunks and eight-port arbitration are not covered.
* The timeout scanner's deadlines, and the abort timing of section 5.6 of the interface specification.
* fp32 rounding, SECDED correction of injected errors and the saturation check in the accumulator bank.
* The accumulator bank at LANES above 1 and ops of kind ``KAY_OPK_RESULT`` beyond their spacing.
* The completion tree states hold only to the stated depth, and the service of work port items only to depth 15.
* The replicator's owner items and its copies set aside for voided partials hold only to depth 16, at two ports, two slots, four members and 16 groups, and the busy marks of uncredited fault decisions are not proved.
  The completion harness assumes that ``partial_owed`` rises before the copied report of the request that passed the partial, and the replicator checker asserts only in simulation that it rises in the cycle after that request's stage (``a_owed_shown``).
  Replays to both ports of a child engine, and busy items served on a second port, are not proved.
* The uplink decisions hold only to depth 24, at two slots and four groups, and the clearing of an era's bits is not reached.
  The time bound of a waiting slot and the scanner's link check are not proved, and the tree run of the completion harness leaves both free.
* The acknowledgement routing of the tracker and the acknowledgement copies of the egress.
* The chunk owner of ``kay_owner`` and the fault descriptors of the ingress.
  The unit test ``owner`` checks the owner in simulation for every chunk and member count, and the ingress checker, bound in the ingress unit tests and the top-level tests, asserts the owner and the fault descriptors.
* Service of a mark at 256 groups, and with serve or release waits longer than those of section 3.
  The replicator serves a ready candidate only while its port's group register is free, so the wait depends on the egress, which can hold a port for any time.
* The drop latency at more than two ports, and the path from the host's register read to ``group_rd_en``.
* Units other than those of section 2.
