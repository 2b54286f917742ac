==========================
Kayes-INR Model Checking
==========================

1. Models
=========

Four Murphi models check the rules of the chunk tracker, of the accumulator bank pipeline, of the tree exchange and of the tree exchange over two links per edge at the smallest sizes at which requests collide.
They are checked with Rumur, and ``make model`` builds and runs every configuration under ``build/murphi/``.
A configuration fails when its verifier reports an error, or when it runs for more than five minutes.
The models are listed in the following table.

=============================  ==========================================================
File                           Subject
=============================  ==========================================================
``kay_chunk_protocol.m``       Members, network, ingress, tracker, replicator and egress
``kay_acc_pipeline.m``         One bank, cycle by cycle, with counters and forwarding
``kay_tree_protocol.m``        A root and two leaf engines exchanging partials and results
``kay_tree_links.m``           The same exchange with a second link on each edge
=============================  ==========================================================

Each model has a constant block at its top.
A configuration is the model with some of those constants replaced, as ``dv/murphi/model.mk`` lists them.

2. Chunk protocol model
=======================

2.1 Scope
---------

The model has one group of two members, rank r on port r, two slots, a quota of one, and a completion window over a few chunk numbers.
Each member sends every chunk, in any order, and resends after a busy or abort NACK.
After a draining NACK the member stops sending that chunk, as the interface specification requires.
The network holds a bounded multiset of messages in each direction, so copies are delayed and reordered, and it may duplicate one message in a run.

The tracker keeps, per slot, the state (accepting, full, aborting, replicating), the chunk, the rank bitmap and a CAM valid bit.
Per group it keeps the status (active, draining, free), the window base, a ring of done bits and the count of slots in use.
Every accepted packet stays in the lanes until a retire step adds it to the slot, and a slot is freed only when its lanes are empty and every port has taken its copy.
Each port has one NACK entry, reserved before its descriptor is queued for the tracker, so a port whose NACK waits stops taking packets.
A timeout may fire once per run on an accepting slot, and the abort is applied only after every descriptor queued at the tracker when it fired has been decided.
There are two start states, one that allows a host teardown at any time and one without it.

A reply that a member cannot expect in its state is an error, and so is a tracker step that the protocol does not allow.
The checked properties are listed in the following table.

==================================================  ===========================================================
Property                                            Meaning
==================================================  ===========================================================
member not counted exactly once                     A completed chunk holds every rank exactly once
chunk completed twice                               No chunk completes in two attempts
result for a chunk that did not complete            No result leaves for an incomplete chunk
slots in use equals occupied slots                  No slot leaks, in either direction
quota respected                                     The group never holds more than its quota
free group holds no slot                            A group becomes free only with no slot
chunk below the base is complete                    The base never passes a chunk that is not done
result after a draining NACK                        A refused member never gets a result for that chunk
every chunk completes or the group is torn down     Liveness: from every reachable state, a state is reachable
                                                    where every member has every result, or the group is free
==================================================  ===========================================================

The liveness property is checked with the timeout and duplicate budgets in force, so it also shows that after the one timeout of a run, every chunk can complete without a second one.

2.2 Configurations
------------------

Three members, or three chunks with timeouts and duplicates together, did not finish within the limit, so the model is run in the three configurations in the following table.
The times are those of ``make model`` on the eight-thread build machine.

=====================  ==========================================================  ==========  ======
Configuration          Constants                                                   States      Time
=====================  ==========================================================  ==========  ======
``protocol_faults``    2 chunks, window 2, 1 message each way, 1 timeout, 1 copy   292,969     19 s
``protocol_window``    3 chunks, window 2, 1 message each way, no timeout or copy  303,460     22 s
``protocol_channels``  2 chunks, window 1, 2 messages each way, 1 timeout, 1 copy  1,899,636   89 s
=====================  ==========================================================  ==========  ======

Every configuration passes.
A fourth run, ``protocol_abort_hit``, leaves an aborted slot in the CAM and must fail (section 4).

2.3 Left out
------------

The following are not modeled:

- tree mode, result packets and the parent timeout;
- group loads, the context generation and the unknown-group drop of a reloaded group;
- the length, format, rank and ``tuser`` checks of ingress, which drop a packet before the tracker;
- more than one group, and quotas above one;
- the 16-bit serial arithmetic of chunk numbers and a 64-chunk window (chunk numbers do not wrap);
- NACK queues deeper than one entry;
- poisoned completions, which take the same path as a timeout abort;
- a second timeout or a second duplicated message in one run;
- three members, and three chunks together with timeouts and duplicates.

3. Bank pipeline model
======================

3.1 Scope
---------

The model is one accumulator bank with two accumulator rows, three contributions per row and two lanes.
Member m sends one packet with one op per row on lane m mod 2, and lane p reaches the bank in the cycles where (p + t) mod 2 is 0.
Packets arrive at any time, and a lane may skip a turn, so every spacing and order of the ops is reached.
When connected, a lane issues the oldest pending op of its window whose row is not blocked.

The pipeline of an op issued in cycle t is listed in the following table.

=====  ===============================================================
Cycle  Step
=====  ===============================================================
t      Arrival counter read and incremented, SRAM read of the old word
t+1    SRAM word out
t+2    SECDED correction (identity in the model)
t+3    Adder stage 1
t+4    Adder stage 2
t+5    Adder stage 3
t+6    Write stage: accumulator write, or result write for a final op
=====  ===============================================================

A read in the cycle of a write to the same row returns the old word, and the SRAM starts with a junk value in every row.
A row value is the set of contributions it holds, and an addition that would add one twice is an error.
An op whose counter read zero adds to the empty set, and an op whose new count equals the member count is final.
Idle pipeline fields are undefined.

Two operand select points are modeled.
With the early select, the operand mux sits in front of adder stage 1 in cycle t+2 and takes the third adder stage's output, the write stage and two history entries.
With the late select, the mux sits inside adder stage 1 in cycle t+3 and takes the write stage and the history entries only.
In both, the operand is the youngest of those sources that holds the op's row, else the SRAM word.
Every source that the mux reaches holds a write that the op's SRAM read did not see.

The checked properties are listed in the following table.

============================================  ==========================================================
Property                                      Meaning
============================================  ==========================================================
contribution added twice                      No contribution is counted twice in a row
final row misses a contribution               The final op writes every contribution, and no junk
arrival counter counts issued ops             The counter equals the ops issued to the row
lane starved by row blocking                  A lane with pending ops loses at most one turn in a row
every row finishes                            Liveness: every row can still reach its final op
============================================  ==========================================================

3.2 Configurations
------------------

The configurations and their outcomes are listed in the following table.

===========================  =====================================  ======  =====================  =======
Configuration                Select, history, blocking window       States  Result                 Time
===========================  =====================================  ======  =====================  =======
``pipeline_select_early``    early, 2 entries, 2 cycles             5,592   passes                 < 1 s
``pipeline_select_late``     late, 3 entries, 2 cycles              7,728   passes                 < 1 s
``pipeline_no_bubbles``      early, 2 entries, 2 cycles, no skips   844     passes                 < 1 s
``pipeline_block_1``         early, 2 entries, 1 cycle              n/a     fails (CE-2)           < 1 s
``pipeline_block_0``         early, 2 entries, 0 cycles             --      fails (CE-1)           < 1 s
``pipeline_late_history2``   late, 2 entries, 2 cycles              n/a     fails (CE-3)           < 1 s
===========================  =====================================  ======  =====================  =======

A failing run stops at its first error, so its state count is not given.
The smallest blocking window for which the row sum is correct is 2 cycles (adder depth minus one), with either select point.
The late select needs a third history entry, because an op issued 6 cycles after another reads the row in the cycle of the other's write, and the late mux looks one cycle further back than the early one.
The failing configurations are kept in ``make model`` as expected counterexamples, so a model that no longer finds them fails.

3.3 Left out
------------

The following are not modeled:

- SECDED errors and the poison bit;
- more than one bank, and the rows a lane sends to other banks in the turns between;
- reuse of a row by a later chunk, and the counter clearing at allocation (the protocol model covers the clearing);
- result-write ops of tree mode;
- a full look-ahead window (a lane here holds at most two packets);
- arithmetic, so the order of additions is not checked, only that each contribution is added once.

4. Counterexamples
==================

Every counterexample found is listed in the following table.

=====  ============================  ==========================================  ==============  ==========================
Id     Configuration                 Stimulus                                    Expected        Seen
=====  ============================  ==========================================  ==============  ==========================
CE-1   ``pipeline_block_0``          Three ops to one row, two of them issued    All three       The row misses the older
                                     1 cycle apart                               contributions   op of the close pair
CE-2   ``pipeline_block_1``          Three ops to one row, two of them issued    All three       The row misses the older
                                     2 cycles apart                              contributions   op of the close pair
CE-3   ``pipeline_late_history2``    Three ops to one row, two of them issued    All three       The row misses the older
                                     6 cycles apart                              contributions   op of the pair, and may
                                                                                                 hold the unwritten word
CE-4   ``protocol_abort_hit``        Timeout abort while member 1's copy is      The copy        Copy dropped as late, and
                                     in flight, copy arrives before the free     misses, and is  the member waits for a
                                                                                 NACKed busy     second timeout
=====  ============================  ==========================================  ==============  ==========================

The shortest traces differ between runs, because the verifier searches with several threads.
One trace of CE-2 issues row 0 at cycles 1, 4 and 6, with the last op final, and the final row lacks the op of cycle 4.
One trace of CE-3 issues row 0 at cycles 1, 4 and 10, and the final op, which read the row in the cycle of the write of cycle 4's op, lacks that op.

Each counterexample is to become the directed test in the following table.

=====  ======================================================================================================
Id     Directed test
=====  ======================================================================================================
CE-1   Bank unit test: two members on different ports offer the same row in consecutive cycles; the second
       must wait, the checker asserts no same-row issue within two cycles, and the sum is exact
CE-2   Bank unit test: one lane offers the same row on two consecutive turns (2 cycles) behind a blocked row;
       the second must wait, and the final row must hold all three
CE-3   Bank unit test: same-row ops 6 cycles apart, the second one final, from random RAM contents; the
       final row must hold every contribution (part of the spacing sweep 1 to 12)
CE-4   Top-level test: timeout abort with a resend reaching the tracker before the aborted slot is freed; the
       resend must be answered (busy NACK at quota, or a new slot), and the chunk completes with no second timeout
=====  ======================================================================================================

5. Decisions
============

The model writer had to decide the points in the following table, and the specification must state each one.

=====  ====================================================================================================
Id     Decision
=====  ====================================================================================================
D-1    A pending abort is dropped when its slot fills before the abort is applied, so the chunk completes.
D-2    A descriptor that waits at ingress for a NACK entry is not yet waiting for the tracker, so it does not
       hold back an abort, and its chunk can be aborted although its last member has arrived.
D-3    A stale abort or free request is ignored once the slot has been freed or reallocated. The model
       discards it exactly, so the allocation number must be wide enough that no slot is reallocated through
       all its values while a request for it waits.
D-4    Abort NACKs go to every member, so a member must ignore an abort NACK for a chunk that it has not sent.
D-5    A member must ignore a busy, abort or draining NACK that arrives after its result, and must accept a
       result while it is about to resend, because an older copy of its contribution may have been added to a
       later attempt.
D-6    An aborting or replicating slot counts against the quota until it is freed, so a resend that arrives
       before the free is NACKed busy.
D-7    A member never gets a result for a chunk after a draining NACK for it, because a draining group allocates
       no slot. The check holds in every configuration.
D-8    The operand select point and the history depth go together: the mux in front of adder stage 1 with the
       third adder stage's output and two history entries, or the mux in adder stage 1 with the write stage and
       three entries (spacings 3 to 6). The blocking window is 2 cycles in both.
D-9    A hit on an aborted slot cannot happen, because the abort removes the slot from the CAM, so the row of
       the tracker decision table for late hits should name complete and full slots only.
=====  ====================================================================================================

The model differs from the architecture plan in one rule.
The plan answers a miss in a draining group with an abort NACK, which members resend, while the interface specification sends a draining NACK that members do not resend.
The model follows the specification. Both rules are live, because a draining group becomes free once its last slot is freed.

6. Running
==========

``make model`` runs every configuration in sections 2.2, 3.2, 7.2 and 8.4 with a five-minute limit each.
It needs the Rumur model checker and a C compiler, and it is not part of CI.
``MODEL_THREADS`` sets the verifier's threads (all of the machine's by default), and ``model-links`` sets it to one.
The verifier's log and counterexample trace of each configuration are left in ``build/murphi/<configuration>.log``.

7. Tree protocol model
======================

7.1 Scope
---------

``kay_tree_protocol.m`` checks the exchange between a root engine and two leaf engines of section 5.8 of the interface specification.
Each engine holds one group, and the root's members are its two children only.
A leaf chunk is accumulated in two steps, the allocation of a slot by the first member and the sending of the partial after the last, so the leaf's own members stand behind those two steps.
A leaf's waiting slot keeps its retry count, and reacts to the parent's result, busy, abort and draining NACKs, to the parent timeout and to the end of the busy delay.
The root keeps, per chunk, an accepting slot with the children added, or a retained result with the children that acknowledged and its replay count.
Results, NACKs, acknowledgements and partials wait in the engines as one flag per child, chunk and kind until the link has room, so replays of one slot merge.

Each direction of each link is a bounded multiset of packets with their epochs, so packets are delayed and reordered.
A run may lose or corrupt a fixed number of packets of any kind (an errored packet is dropped at ingress, as a lost one is never seen), and the root's timeout may abort an accepting slot a fixed number of times.
The parent timeout and the acknowledgement timer fire at any time after their packet has left, so the model also covers timings that the rule on the parent timeout excludes.
With teardowns enabled, the host tears down the three groups in any order, and loads each again with the next epoch once it is free and every teardown has been written.

A packet of a chunk that the leaf never sent in its epoch is an error, except for an abort NACK, which goes to every child.
An acknowledgement of a result that the root never formed in its epoch is an error as well.
The checked properties are listed in the following table.

====================================================  ================================================================
Property                                              Meaning
====================================================  ================================================================
partial of another epoch in the sum                   A result is formed from partials of the root's own epoch only
result of another epoch taken                         A leaf never takes a result from an older epoch
parent answers a chunk the leaf never sent            No result, busy or draining NACK for a chunk without a partial
acknowledgement of a result never sent                No acknowledgement without a result of the same epoch
quota respected at the leaves, at the root            In use at most the quota, plus the base chunk in a tree group
leaf done only after the root formed its result       A leaf's members never get a result the root did not form
retained result only for a chunk every child added    Each child's partial is counted exactly once per result
free group holds nothing                              A group becomes free with no slot and no reply waiting
every chunk ends at every leaf                        Liveness: from every state, a state is reachable where every
                                                      leaf chunk has its result or was refused by a draining leaf,
                                                      or the root counted a tree error
====================================================  ================================================================

A child is added to a root slot only when it is not already in it, so the exactly-once property is carried by the slot's bitmap, and the first two invariants catch a partial or result that crosses an epoch.
The links hold at most ``CAPACITY`` packets each way and a sender waits while its link is full, so the liveness property also shows that these bounds cannot stop the exchange.

7.2 Configurations
------------------

The configurations are listed in the following table.
A failing configuration stops at its first counterexample, which ``make model`` requires.
The times were taken with eight verifier threads on a shared, heavily loaded machine, so they vary between runs.

======================  ================================================================  ==========  =====================  ======
Configuration           Constants                                                         States      Result                 Time
======================  ================================================================  ==========  =====================  ======
``tree_base``           1 chunk, quota 1, 2 packets each way, 2 lost, no root abort       130,870     passes                 21 s
``tree_abort``          1 chunk, quota 1, 2 packets each way, 1 lost, 1 root abort        775,796     passes                 143 s
``tree_chunks``         2 chunks, quota 1, 1 packet each way, none lost, no root abort,   917,069     passes                 202 s
                        quiet timers
``tree_quota2``         2 chunks, quota 2, 3 slots, otherwise as ``tree_chunks``          680,762     passes                 159 s
``tree_teardown``       1 chunk, teardown and reload, otherwise as ``tree_chunks``        123,026     passes                 20 s
``tree_orphan``         1 chunk, 1 packet each way, 2 lost, 1 root abort, quiet timers,   124,172     fails (TCE-1)          22 s
                        and the earlier rule that acknowledges every result that
                        finds no slot
``tree_stale``          As ``tree_teardown`` without the epoch check                      572         fails (TCE-2)          < 1 s
``tree_no_retain``      As ``tree_orphan`` with the specification's rule, and the root    27,808      fails (TCE-3)          7 s
                        frees its slot when it sends the result
======================  ================================================================  ==========  =====================  ======

The timers of ``tree_base`` and ``tree_abort`` fire at any time.
``tree_base`` allows two lost packets and no root abort, and ``tree_abort`` one lost packet and one root abort.
The larger configurations let the timers fire only once nothing of the chunk is in flight between the root and that child (``EARLY_TIMERS`` false), which stands for the rule that the parent timeout exceed the parent's own timeout and the round trip.
The default constants hold the rule of the interface specification for a result that meets no slot (``ORPHAN_DROP``), and ``tree_orphan`` runs the earlier rule, which acknowledges every such result and fails.

7.3 Left out
------------

The following are not modeled:

- intermediate engines, a root with members of its own, and more than two children;
- the leaf's own members, their NACKs and the leaf's own timeout, which stand behind the allocation and the sending of the partial;
- uncorrectable errors, because an errored partial aborts the chunk locally as a draining NACK does, and a flagged result is taken as a result;
- the busy delay and every timer value, which only order events;
- counters, status packets and the completion record;
- the order of packets on a link, which the model does not keep;
- two chunks together with lost packets, root aborts or early timers, and teardown together with them, which ran past five minutes;
- two lost packets together with a root abort while the timers fire at any time, which ran past five minutes (``tree_base`` and ``tree_abort`` each take one of them away);
- a second teardown and reload in one run.

7.4 Counterexamples
-------------------

The counterexamples of the tree model are listed in the following table.

======  ====================  ===================================================  ====================  ===============================
Id      Configuration         Stimulus                                             Expected              Seen
======  ====================  ===================================================  ====================  ===============================
TCE-1   ``tree_orphan``       Leaf A's partial is added and the root's result to   A's members get the   A acknowledges and drops the
                              A is lost, and so is the replay that answers A's     result, or the root   replay, the root frees the slot
                              first resend; A's next parent timeout passes its     counts a tree error   and marks the chunk done, and
                              retry limit and aborts the chunk locally; the next                         A's later partials are dropped
                              replay reaches A with no slot for the chunk                                as late for ever
TCE-2   ``tree_stale``        Both leaves are torn down with partials in flight,   The old partials are  They are added to the new
                              and the root is freed and loaded with the next       dropped as unknown    epoch's chunk 0
                              epoch before they arrive, with no epoch check        group
TCE-3   ``tree_no_retain``    The root frees its slot when it sends the result,    The result is sent    The root drops every resend as
                              and the result to one leaf is lost                   again                 late, and the leaf never ends
======  ====================  ===================================================  ====================  ===============================

TCE-1 follows the earlier tracker decision table, which answered every result that finds no slot with a second acknowledgement (outcome 13).
It needs no timing the specification excludes, only two lost packets, and a reset of the leaf in mid-traffic reaches the same state without any loss.
The model passes when a leaf or intermediate acknowledges a result that finds no slot only for a chunk it has completed, and drops any other such result as a protocol error without a reply.
The root then keeps its retained slot.
The members resend after the local abort, the leaf's next partial hits the retained slot, and the replay it draws is taken by the leaf's new waiting slot.
A leaf that never sends the chunk again leaves the root to its retry limit and a tree error (TD-5).

Each counterexample is to become the directed test in the following table.

======  ==============================================================================================================
Id      Directed test
======  ==============================================================================================================
TCE-1   ``tree_reset_leaf``: leaf A is reset after two partials and loaded again, so the root's replays find no slot;
        every chunk must still reach A's members. ``tracker_*``: results that find no slot for a done chunk, a chunk
        before the base, an open chunk and a chunk beyond the window
TCE-2   ``tree_teardown_leaf``, ``tree_teardown_root``: the tree is torn down with partials in flight and loaded with
        the next epoch; the new job's results are exact and carry the new epoch
TCE-3   ``tree_errored_result``, ``tree_dropped_ack``: a lost result and a lost acknowledgement are recovered by
        the retained result
======  ==============================================================================================================

7.5 Decisions
-------------

The model writer had to decide the points in the following table, and the specification must state each one.

=====  ====================================================================================================
Id     Decision
=====  ====================================================================================================
TD-1   A leaf or intermediate acknowledges a parent result that finds no slot only when its chunk is before
       the window base or done within the window. Any other such result, including one for a chunk its
       members were refused, is a protocol drop without a reply, so the root keeps the result (TCE-1).
TD-2   Replays of a retained slot merge, and a replay counts against the retry limit only when none is
       waiting, so a partial that hits the slot while a replay waits adds no retry.
TD-3   The parent timeout and the acknowledgement timer start when the packet leaves the port, not when it is
       queued, so a held link does not use up retries.
TD-4   Abort NACKs go to every child, so a child ignores an abort NACK for a chunk whose slot is not waiting.
TD-5   After the root's retry limit a child that never got the result cannot end the chunk in that epoch,
       because its partials are late at the root. The tree error is the only sign, and the host must tear
       the tree down.
TD-6   A draining root frees an accepting slot whose missing child was torn down only through its timeout,
       so a teardown of the tree can take the root's timeout.
TD-7   A group of the next epoch may be loaded while other groups of the tree still drain the old one. The
       epoch check alone keeps the old packets out (TCE-2), and the host loads a group only after writing
       every teardown of the tree.
=====  ====================================================================================================

``make model`` runs the tree configurations as the ``model-tree`` target.

8. Tree model with two links per edge
=====================================

8.1 Scope
---------

``kay_tree_links.m`` checks the second tree of a group before its RTL is written.
It keeps the root and the two leaf engines of section 7, and gives each edge a first and a second link.
Each link has an up and a down direction, and each direction holds a bounded multiset of packets, so packets are delayed and reordered.
A link direction may fail for good at any moment, which drops the packets in flight on it and every packet sent on it later.
With ``ONE_WORKS`` set, a failure is allowed only while the other link of the same edge is whole, so one link of every edge keeps working in both directions.
A separate budget loses single packets on working links.

Each leaf group keeps its current uplink, its two-bit link generation, a hold-off flag and a count of toggles.
Each waiting slot keeps its retry count and the link of its last send, and a partial request takes the current uplink and generation when it is made.
The leaf toggles on a parent timeout or on an abort NACK with the held flag clear, when the slot's last send was on the current uplink and no hold-off runs.
Timeouts and aborts with the held flag clear count against PTIMEOUT.retries, while busy NACKs, aborts with the held flag set and scanner resends do not.
The event that reaches the retry limit ends the chunk locally and does not toggle.
The scanner resends every waiting slot whose last send was on the other link.
An accepted result is acknowledged on the current uplink, and a result for a completed chunk is acknowledged again on both parent ports.
The host may write LINK commands, which move the uplink and the generation and start the hold-off without being counted.

The root keeps a port bit and a stored generation per child, which every partial from that child moves unless the partial is exactly one generation behind the stored one.
Results and abort NACKs are queued on the link that the bit names at that moment, and an abort NACK carries the held flag when the aborted slot had the child's partial.
Busy NACKs leave on the link that the refused partial arrived on.
A replay started by the acknowledgement timer leaves on both links of the edge (``REPLAY_BOTH``, see LD-7), while a replay started by a partial that meets the retained slot follows the bit.
The retained slot and its replay limit are those of section 7.

8.2 Timers
----------

The model has no clock.
Each timer fires only in the states that the configuration rule on its setting allows, as listed in the following table.

===============================  ==========================================================================
Timer                            Fires when
===============================  ==========================================================================
Parent timeout of a leaf slot    Nothing of the chunk is in flight or queued between the root and the leaf,
                                 the root holds no accepting slot with the leaf's partial, the root has not
                                 met a resend of the slot since the acknowledgement timer last fired, no
                                 partial of an older generation of the leaf is on its way, and the scanner
                                 has resent every slot last sent on the other link
Hold-off                         Ends at the group's next parent timeout, or when nothing of the group is
                                 in flight, the root holds no accepting slot and the scanner is done
Root timeout                     A missing child's slot waits with nothing of the chunk on its way
                                 (with ``SLOW_MEMBERS``, also while the child still accumulates)
Acknowledgement timer            Nothing of the chunk is in flight to or from either child. Its last
                                 replay, and the end of the chunk, wait until every child still waiting
                                 has met the retained slot with a resend
===============================  ==========================================================================

These conditions stand for the configuration rules.
The parent timeout exceeds the parent's timeout and the round trip, the hold-off (one parent timeout) exceeds every link delay, the root's timeout exceeds the round trip and the busy delay, and the retained life exceeds the child's parent timeout and two round trips.
A parent timeout ends the hold-off because every waiting timer of the group restarts at or after the last toggle, when the slot that caused it and the scanner resend.

8.3 Properties
--------------

The checked properties are listed in the following table.

==============================================================  =============================================================
Property                                                        Meaning
==============================================================  =============================================================
chunk completed twice                                           The root forms at most one result per chunk, so no partial is
                                                                counted in two results
result that the root never formed taken                         A leaf accepts only the result of its own chunk
leaf done only after the root formed its result                 As in section 7
parent answers a chunk the leaf never sent                      As in section 7
acknowledgement of a result never sent                          As in section 7
quota respected at the leaves, at the root                      As in section 7
no local abort or tree error while one link of each edge works  With ``NO_ABORT`` and no lost packets, no leaf aborts a chunk
                                                                locally and the root counts no tree error
port bit moved back to an older generation                      A partial never moves the root's stored generation further
                                                                behind the leaf's current one
partial of the current generation left the port bit behind      A partial of the leaf's current generation always moves the
                                                                bit (``WRAP_CHECK``)
port bit names the link of its generation                       Every change of the uplink flips the link and moves the
                                                                generation by one, at the leaf and at the root
partial more than one generation old on its way                 No partial in flight is more than one generation behind
toggle without a lost packet while both links work              A leaf whose edge has no failure toggles at most once per
                                                                packet of its edge lost on a working link
every chunk ends at every leaf                                  Liveness: from every state, a state is reachable where every
                                                                leaf chunk has its result, or the root counted a tree error
==============================================================  =============================================================

The toggle bound is the livelock check.
While both links of an edge work, its leaf toggles only on a lost packet, so toggling stops once the losses of a run are spent, and the liveness property then shows that every chunk can complete.

8.4 Configurations
------------------

Every configuration runs on one verifier thread (``MODEL_THREADS=1``).
The configurations are listed in the following table.

======================  ============================================================  ==========  =====================  ======
Configuration           Constants                                                     States      Result                 Time
======================  ============================================================  ==========  =====================  ======
``links_fail``          1 chunk, 1 packet each way, 2 link directions fail            8,548       passes                 1 s
``links_fail4``         As ``links_fail`` with 4 link directions failing              23,572      passes                 3 s
``links_capacity``      As ``links_fail`` with 2 packets each way                     9,128       passes                 < 1 s
``links_chunks``        2 chunks, 1 link direction of the first leaf's edge fails     373,982     passes                 78 s
``links_loss``          No failure, 2 packets lost, local aborts allowed              15,382      passes                 1 s
``links_slow``          As ``links_fail`` with slow members, local aborts allowed     322,843     passes                 34 s
``links_no_held``       As ``links_fail``, every abort NACK may toggle                995         fails (LCE-1)          < 1 s
``links_no_hold_off``   As ``links_chunks`` on either edge, no hold-off               86,080      fails (LCE-2)          9 s
``links_no_gen``        As ``links_slow`` with ``NO_ABORT``, no generation check      4,749       fails (LCE-3)          < 1 s
``links_reack_one``     As ``links_fail``, second acknowledgement on the current      5,211       fails (LCE-4)          < 1 s
                        uplink only
``links_count_all``     As ``links_fail``, busy NACKs and held aborts counted         6,580       fails (LCE-5)          1 s
``links_replay_one``    As ``links_fail``, acknowledgement timer replays follow the   4,055       fails (LCE-6)          1 s
                        port bit
``links_slow_abort``    As ``links_fail`` with slow members                           17,332      fails (LD-10)          2 s
``links_host_wrap``     As ``links_fail`` with 2 LINK commands                        11,679      fails (LCE-7)          1 s
======================  ============================================================  ==========  =====================  ======

The times are those of one verifier thread on a shared, heavily loaded machine, and leave out the compilation of each configuration, which takes about 15 s.
``make model-links`` took about nine minutes in all.
With one failure, the two leaves are symmetric, so ``links_chunks`` lets only the first leaf's edge fail (``EDGE0_ONLY``).

The runs that pass keep ``NO_ABORT`` unless losses or slow members are allowed, because a lost packet on the working link, or a root timeout before a slow leaf has sent, can use up the retries as in release 1.4.
``links_host_wrap`` and the runs that take a fix away must each produce their counterexample, which ``make model`` requires.

8.5 Left out
------------

The following are not modeled:

- intermediate engines, so the chain of a leaf and an intermediate switching together is left to the testbench;
- the bound of (PTIMEOUT.retries + 1) parent timeouts since the first send, which needs a clock;
- the retry limit of groups without a second parent port, since every leaf here has one;
- teardown, epochs, draining NACKs and LOAD, including the LOAD refusals of the second ports;
- members of the root other than the two leaves, and more than one child per port;
- the acknowledgement mirror queue of the egress and its overflow, so an acknowledgement copy is never dropped for lack of room;
- the group busy marks of uncredited refusals, so every busy NACK is sent;
- two chunks together with more than one link failure, lost packets or slow members, which ran past five minutes;
- the order of packets on a link;
- the second copy of a replay started by a partial, which the engine sends on both links and the model on the port bit's link alone (LD-7).

8.6 Counterexamples
-------------------

The counterexamples of the model are listed in the following table.
LCE-1 to LCE-5 are the review findings ST-1 to ST-5 found again with their fix taken away.

======  =======================  ====================================================  ====================  ===============================
Id      Configuration            Stimulus                                              Expected              Seen
======  =======================  ====================================================  ====================  ===============================
LCE-1   ``links_no_held``        Leaf B's first up link fails and the root aborts      A never toggles       A toggles onto its second link
                                 the chunk, which holds leaf A's partial; every                              although nothing of its edge
                                 abort toggles                                                               was lost
LCE-2   ``links_no_hold_off``    Two chunks; the up link fails, one chunk's timeout    At most one toggle    Two toggles while an old
                                 toggles, and the abort of the other chunk, which      per parent timeout    partial is on its way, so it is
                                 answers its send on the old link, toggles back                              two generations behind
LCE-3   ``links_no_gen``         An abort crosses leaf B's first partial and toggles   The bit stays on the  The bit moves back to the old
                                 B; the partial on the old link arrives after B's      new link              link
                                 resend on the new one, with no generation check
LCE-4   ``links_reack_one``      The first link fails both ways while only leaf B's    The acknowledgement   Every acknowledgement is lost,
                                 acknowledgement is in flight; the second              reaches the root      and the root ends the chunk as
                                 acknowledgement leaves on the current uplink only                           a tree error
LCE-5   ``links_count_all``      Leaf B's link fails; the root's aborts, which hold    A completes           A ends the chunk locally
                                 leaf A's partial, count against A's retries
LCE-6   ``links_replay_one``     The first link fails up with leaf B's                 The replay reaches B  Every replay is lost, and the
                                 acknowledgement in flight, then down; B has           by the second link    root ends the chunk as a tree
                                 completed and sends nothing, and the replays follow                         error
                                 the port bit onto the failed link
LCE-7   ``links_host_wrap``      LINK to the second link and back, with no partial     The newest partial    It looks one generation behind
                                 between, then a toggle, move leaf A three             moves the port bit    and is ignored. With the link
                                 generations past the root's stored one                                      that the bit names failed down,
                                                                                                             A then ends the chunk locally
======  =======================  ====================================================  ====================  ===============================

LCE-6 is not covered by the fixes of the review.
The second acknowledgement on both parent ports recovers a lost acknowledgement only when the way down still works, because a completed child sends nothing of its own.
When a link fails in both directions while only the acknowledgement is in flight, the parent must reach the child by the other link, and the model passes when a replay started by the acknowledgement timer leaves on both p and alt(p) (LD-7).
Both rules are needed, as LCE-4 and LCE-6 show.

LCE-7 shows the limit of the two-bit generation.
The comparison "ignore a partial exactly one generation behind" is exact while partials in flight are at most one generation old, which the property of section 8.3 confirms for toggles, because the hold-off spaces them.
A generation three ahead of the stored one is not told apart from one behind, and only LINK commands, or partials of two generations in a row all lost, reach it.
The leaf then recovers only at its next toggle, which costs retries.

Each counterexample is to become the test in the following table.

======  ==============================================================================================================
Id      Test
======  ==============================================================================================================
LCE-1   Tree test with one child's second link and the other child's first link dead; directed test that an abort
        with the held flag set never toggles
LCE-2   Directed test with an abort crossing the resend on the new link, and an abort inside the hold-off
LCE-3   Tree test with a delayed old link that delivers stale partials after a switch
LCE-4   Tree test with the up link failing while only acknowledgements are in flight
LCE-5   Tree test at the recommended settings with one child's link failing both ways and no local abort
LCE-6   Tree test with the current link failing in both directions while only one child's acknowledgement is in
        flight; the chunk must end with no tree error
LCE-7   Directed test: LINK, LINK back and a toggle with no partial between them, then the newest partial must
        move the port bit (or the LINK limit of LD-9 must hold)
======  ==============================================================================================================

8.7 Decisions
-------------

The model writer had to decide the points in the following table, and the specification must state each one.

=====  ====================================================================================================
Id     Decision
=====  ====================================================================================================
LD-1   An event that passes the retry limit ends the chunk locally and does not toggle.
LD-2   The scanner resends waiting slots only. A slot in its busy delay keeps its link bit and resends on the
       current uplink when the delay ends.
LD-3   The scanner resends within cycles of a toggle, before any parent timeout of the group or the end of
       the hold-off. The hold-off is needed only for aborts that cross that resend.
LD-4   An abort NACK with the held flag clear toggles a slot in its busy delay. The root's timeout must
       therefore exceed RETRY.delay plus the round trip, else a healthy leaf toggles.
LD-5   A busy NACK is queued per refused packet on its arrival link. Merging the busy NACKs of one chunk
       onto the first arrival link lost the answer to a resend on the new link, and the slot's timeout then
       moved the leaf back onto the failed link.
LD-6   A replay that waits in a queue stays on its link when the port bit moves, so a leaf's resend on the
       new link that merges with it gets no replay of its own and waits for the acknowledgement timer.
LD-7   A replay started by the acknowledgement timer leaves on both links of a port with a second port
       (LCE-6). The engine sends the replays started by partials on both links as well, because that needs
       no record of what started a replay. The model keeps those on the port bit's link: with them on both
       links the two-chunk configuration grew from 373,982 states to more than 2.6 million and ran past the
       five-minute limit. Their second copy is a result of a chunk that the child may already have
       completed, which the timer's copies on both links already exercise.
LD-8   Replays started by partials count against the root's replay limit as in release 1.4. Stale partials
       and the other child's resends can therefore shorten the retained life below PTIMEOUT.retries times
       TIMEOUT, and the retained-life rule must leave room for them.
LD-9   LINK commands must not move a group's generation three past the parent's stored one (LCE-7). The
       specification should allow at most one LINK per group between two partials, or accept that the
       group then needs a toggle, and its retries, to move the port bit. The model checks no remedy.
LD-10  A root timeout before a slow child's first partial sends it an abort with the held flag clear, which
       toggles it. ``links_slow`` shows that this is safe, but together with a link failure it can end a
       chunk locally, so the no-abort rule holds only while every child sends within the root's timeout.
=====  ====================================================================================================

``make model`` runs these configurations as the ``model-links`` target.
