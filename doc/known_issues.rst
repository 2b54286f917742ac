=======================
Kayes-INR Known Issues
=======================

1. Open items
=============

Every failing test, missed target, unmet check and weakness found by reasoning is listed in the following table with its reason.

=====  ======================================  ==================================================================
Id     Item                                    Reason
=====  ======================================  ==================================================================
KI-4   Uneven bank load when PORTS does not    Row r goes to bank r mod PORTS, so with 3, 5, 6 or 7 ports the
       divide 16                               first banks receive one more row per chunk and saturate first
KI-7   Egress idle cycles with PORTS 3, 5, 6   Each 16-row copy waits up to PORTS-1 cycles for its first slice,
       or 7                                    leaving 1 to 4 idle cycles per 17-beat packet at egress
KI-10  A leaf's parent link carries four       A partial or a result between engines is fp32, 65 beats for a
       times the member traffic per chunk      2,048-element chunk against 17 for E4M3, so a leaf whose members
                                               send at line rate on several ports can fill its parent link; the
                                               engine holds the partials in their slots meanwhile and
                                               accumulation goes on, but the tree's rate is that of the link
KI-11  A child can be left without a result    When the parent reaches its retry limit on a retained result, it
       after the parent's retry limit          frees the slot and marks the chunk done; a child that never
                                               received the result then has its partials dropped as late and
                                               aborts the chunk locally on every attempt until the tree is loaded
                                               again (the tree error is counted and interrupts); the retry limit
                                               and timeouts must cover the longest link outage; every attempt
                                               ends in an abort NACK and a counted, interrupting error, so this
                                               is neither a hang nor a wrong sum
KI-12  Control unit holds a second copy of     Host reads of the per-group counters use their own copy of each
       the per-group counter memory            counter RAM so that a read never delays an event; this doubles
                                               that memory
KI-13  Verilator 5.052 defects in the          ``$past`` and ``$stable`` of a net declared in a generate loop
       coverage models                         share the first copy's history, the index of a compound assignment
                                               is evaluated twice, and a nonblocking write after a semaphore wait
                                               can be lost; the checkers and testbenches are written around them
                                               (doc/verification.rst, section 4.2.6), and a new checker must
                                               follow the same rules
KI-15  Paths between units are timed without   The whole-netlist timing of ``make synth`` takes every net over
       layout's buffer trees                   its driver's capacitance limit as an ideal net and uses port 0's
                                               unit netlists for every port, so the README's figure for the paths
                                               between units is an estimate (doc/implementation.rst, section 5)
KI-16  Some proofs are bounded or small        The completion tree states are proved to depth 20 at SLOTS 2, and
                                               the service bound of group marks (128 cycles in serve mode, 180 in
                                               release mode) is proved at 16 groups, one block of the candidate
                                               search, so the 2,048-cycle figure for 256 groups is extrapolated;
                                               the work port's ``a_slot_order`` and queue bound are proved
                                               unbounded; the replicator's owner-only delivery of reduce-scatter
                                               results is proved to depth 16 (doc/formal.rst)
KI-18  The second mutant draw is not half      Only 16 datapath lines were added after the first draw, one of
       datapath                                which does not build, so the added rows are 20 control and 15
                                               datapath
KI-21  top_buffer_wide fails its check that    A lane drains a 16-bit row, two beats, on every bank turn, faster
       tready falls                            than one port delivers 33-beat packets, and no decision waits at
                                               the tracker, so no legal stimulus found fills the packet buffer
                                               with 16-bit packets at the top level; every result and counter of
                                               the test is right, and the test is in dv/known_failing.txt
KI-22  The E5M2 saturated-flag window of the   For E5M2 sums the generator takes the flag as sure when the low
       generator is per chunk                  end of one element's window and the high end of another's
                                               overflow, where either alone leaves it open; the rule is stricter
                                               than the bound allows and could fail a correct result, and it is
                                               kept so that the outputs of released scenarios stay the same (the
                                               new formats check the flag per element)
KI-23  The range flag has no formal proof      The accumulator's per-row range flag and the completion unit's
                                               per-slot flag are checked in simulation by models in their
                                               checkers; the bank proofs leave the adder's range output free
KI-25  The first-error capture names a         A packet from the parent that fails an ingress check is captured
       parent's packet by two groups           with the engine's own group, as the per-group counters count it,
                                               and one dropped by the tracker with the uplink group of its
                                               header; both are as the specification states (section 9.6), and a
                                               host must map the uplink group itself in the second case
KI-26  Exact throughput collapses past the     An exact chunk holds a pair of slots, so the banks hold 32 exact
       slot-pair capacity                      chunks; the throughput scenario with exact groups gives 99.90% at
                                               member skew 400, 90.61% at 600 and 4.42% at 800 (``make test-
                                               long``), where members that start up to 800 cycles apart hold
                                               every pair while the others are refused and resend, and E4M3
                                               groups held to 32 chunks give the same 4.42%
KI-27  Latency with all members in one cycle   The three conversion stages that every result passes (ER-1) raise
       is at its limit                         it from 61 to 64 cycles, the limit, for every format and operator
                                               (``make test-long``); a lone final contribution takes 45
KI-28  The coverage run leaves out tests       The tests that the run leaves out by their points were chosen on
       whose points were hit by others         commit 1fdad36 of release 1.3, whose merge of the remaining tests
                                               had every point of the merge of all tests (Top-Level Verification
                                               Plan, section 4.2.1). For release 1.5 the unit tests of the units
                                               that the second tree changed (completion_tree,
                                               completion_tree_busy, control_small, tracker_reduced,
                                               tracker_abort_meets, ingress_small) are back in the run, and every
                                               new test joins it except the one-engine tree tests (KI-35). The
                                               comparison of the two merges was not made again for release 1.4 or
                                               1.5: a coverage run of every test did not fit beside the layout
                                               and the CI measurement in the time of this release. A left-out
                                               test with a point of its own would show as a lower line or branch
                                               figure or as an unhit cover point, so the comparison must be made
                                               again on the release RTL.
KI-29  CI's two-core time is over the          Release 1.3's CI command took 64 min 1 s on two cores. With
       90-minute aim                           the second tree, the voided partials and the crossing tests,
                                               ``.ci/run`` under ``taskset -c 0,1`` on commit b548333 took 1
                                               h 31 min 27 s (10,784 s of processor time, 3.4 GB peak) while
                                               the other six cores were mostly idle: lint, elab, formal and
                                               mutants 12.9 min, ``make test`` 34.7 min and the coverage run
                                               43.8 min. That run failed in its coverage step, where
                                               tree_cross_bound and tree_cross_link_timeout ran over their
                                               wall-clock limit of 300 s in the coverage model, and every
                                               other check passed. Since then those two rows have a limit of
                                               600 s and every crossing sweep is about 30% shorter, and the
                                               two-core time of the last commit was not measured. It stays
                                               under CI's limit of 120 minutes by the figures above, but not
                                               within the 90 minutes aimed at, and the default-build tests of
                                               ``make test`` (each 2 to 3 minutes on two cores) and the
                                               coverage models of the tree testbench are where time can be
                                               won.
KI-30  An all-gather abort reaches no port A   all-gather chunk completes in the decision that accepts its one
                                               contribution, whose op writes the result buffer and reads no
                                               accumulator word, so no timeout or uncorrectable accumulator error
                                               can abort it; the replicator's rule that sends an all-gather abort
                                               NACK to the owner alone is kept and checked by the replicator's
                                               unit test and checker, but no top-level stimulus reaches it, and
                                               the top-level test of a double-bit error in an all-gather chunk
                                               checks the flagged result to every member instead
KI-31  Two changed units have fewer than two   Among the new lines of release 1.4, the statistics unit has no
       mutant rows                             one-line statement that the draw can take (its change is one term
                                               of a multi-line expression) and the lane scheduling unit has one,
                                               so the sixth draw gives them 0 and 1 rows against the two asked
KI-32  Short reduce-scatter and all-gather     A reduce-scatter or all-gather packet waits three cycles for its
       packets are judged later                owner after its lookup, so a packet of one to five payload beats
                                               is judged one to three cycles later than an allreduce packet, and
                                               a port's stream of such short packets is taken at four in nine
                                               cycles; full chunks (16 beats or more) are not affected
KI-33  The all-gather delivery figure counts   As the specification defines it, the all-gather throughput figure
       accepted chunks only                    is result beats delivered over the result beats of accepted
                                               contributions, so contributions refused busy do not lower it; the
                                               measurements also print accepted over offered contributions
KI-34  Collective tests at the default build   ``top_coll_default`` sends each input format once per collective
       are few                                 and ``top_coll_wide`` the 64-member groups; every output format,
                                               both saturation policies, the operators, the owner rule and the
                                               faults are tested at the reduced or the eight-port LANES 32 build
KI-35  Some second-tree tests are not in the   Verilator 5.052 turns the tree testbench's top module, with the
       coverage run                            one-engine second-tree tests compiled into it, into C++ that does
                                               not build (the module's header includes the tree package ahead of
                                               the interface classes that the package's virtual-interface arrays
                                               name). The Verilator models therefore leave those tests out, and
                                               the 14 tests (tree_child_link_*, tree_parent_link_*) run in the
                                               simulator in ``make test`` only. ``completion_tree_wrap``, which
                                               runs past the 2^24-cycle wrap of the cycle count, ran for more
                                               than 28 minutes in its coverage model without ending and is left
                                               out as well. Their lines and cover points count in the coverage
                                               run only where other tests hit them, so the wrap of the hold-off's
                                               era bits is not in the line figure.
KI-36  A pick that meets a toggling event      A waiting slot whose pending resend is picked in the cycle of an
       sends one partial on the old uplink     event that toggles its group reads the uplink before the toggle,
                                               so that partial leaves on the old uplink; the slot then resends on
                                               the new uplink after the link decision. The extra partial is
                                               dropped by the parent as a duplicate or late, or lost with the
                                               failed link. Found by reading the RTL; no test makes the two meet.
KI-37  The engine does not enforce the LINK    Rule 7 of interface section 5.10.6 (at most one LINK command to a
       spacing rule                            group between two of its partials) is the host's to keep. Three
                                               changes of the link generation with no partial between them make
                                               the next partials look one generation behind at the parent, which
                                               then ignores them until the group's next toggle (LCE-7 of the two-
                                               link model).
KI-38  The two-link model leaves cases out     The tree model with two links per edge has no intermediate engine,
                                               no clock (so no time bound of a waiting slot), no teardown, epoch
                                               or LOAD, and keeps replays started by partials on the port bit's
                                               link, where the engine sends them on both links (Kayes-INR Model
                                               Checking, sections 8.5 and 8.7); the chain of a leaf and an
                                               intermediate switching together is tested in the tree testbench
                                               only.
KI-40  The second tree is built and tested     VERSION stays 0x0104, because the comparison of the coverage merges
       but not closed as release 1.5           (KI-28) and the two-core time of the CI command (KI-29) are not
                                               complete; its synthesis and layout are given in the README and
                                               doc/implementation.rst
KI-41  Timing of groups without second ports   The long tests of groups without second ports give slightly
       moved from release 1.4                  different figures than in release 1.4 (throughput 99.71% against
                                               99.94%, 9,405 offered packets against 9,403, robustness with 2.38%
                                               of packets corrupted against 1.88%), so some cycle of those
                                               groups' handling moved, while every result and target holds. The
                                               change was not traced to its unit.
KI-43  The healthy leaf of a link-failure      With all 24 chunks sent at once and quota 8, the members of leaf B
       test can toggle once                    can be refused busy for longer than the root's TIMEOUT while the
                                               root waits for leaf A, so rule 6 of interface section 5.10.6 does
                                               not hold. The root then aborts without the held flag, and leaf B
                                               toggles onto its working second link. ``tree_perf_link_both``
                                               saw this once on the RTL with voided partials (chunk 22, whose
                                               partial from leaf B left 4,650 cycles after the root allocated it
                                               against a TIMEOUT of 2,400), and every chunk still completed
                                               right with no local abort or tree error; the long tests of the
                                               second tree therefore allow leaf B one toggle, where they allowed
                                               none before.
=====  ======================================  ==================================================================
