=========================
Kayes-INR Design Review
=========================

1. Scope
========

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show.
A second set of cases was found later by reading the plan against the requirements, and the model checker added its own.
Each finding is listed below with its severity, the fix or the reason for none, and the test or run that covers it.
Test names are those of ``make test`` (lists in ``dv/``), and model names are those of ``make model``.

2. Findings on the plan
=======================

The findings of the first review are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
DR-1   A slot aborted after some members drained is           Data            Allocation clears the slot's arrival counters in every      ``top_timeout_abort``, ``tracker_*``,
       reallocated and its first op adds to the old partial   corruption      bank and its row-done bits, and tags later events with a    ``acc_bank_*`` (reuse of a partly filled slot)
                                                                              new allocation number
DR-2   An op issued 3 to 6 cycles after another to the same   Data            Forwarding from every older op whose write the read did     ``acc_bank_*`` (spacing sweep 3 to 12),
       row picks its operand after that op left the pipeline  corruption      not see; spacings 1 and 2 are blocked by the lanes          ``kay_acc_pipeline`` model
DR-3   A double-bit error on a non-final op is written back   Data            Per-slot poison bit turns completion into an abort; SECDED  ``acc_bank_*`` (injected errors, never-written
       with fresh check bits; unwritten rows raise errors     corruption      is checked only where the word is the operand; result       rows), ``egress_*``
                                                                              copies with a double error are flagged
DR-4   A held egress port drops NACKs, so members never       Hang            NACKs are never dropped: a refusal with a NACK credit       ``top_held_port``, ``egress_*``
       resend                                                                 waits in the port's queue, one without a credit marks its
                                                                              group for an all-chunks busy NACK
DR-5   Teardown changed the generation, so in-flight members  Specification   Generation changes only at load; a draining group accepts   ``top_teardown``, ``tracker_*``
       were dropped as unknown group                          violation       hits and answers misses with a draining NACK
DR-6   A tree child times out while waiting for its parent    Hang            Not built (tree mode); the rule is kept for tree mode       Not built
       and can never finish the chunk
DR-7   After a timeout abort, resends hit the aborted slot    Hang            The abort removes the slot from the CAM in the same         ``top_timeout_abort``, ``tracker_*``
       and are dropped as duplicates                                          tracker event; a hit on a full slot is late
DR-8   One downcast before the result buffer rounds a         Data            The result buffer holds fp32 and each egress port converts  ``top_formats``, ``top_saturate``
       partial to fp8 and scales twice                        corruption      for its destinations; tree copies are not built
DR-9   Retirements and frees through the tracker need more    Hang, missed    Lane counts live outside the tracker; descriptors and       ``top_short_packets``, ``tracker_*`` (short-
       than one event per cycle and starve                    throughput      internal requests alternate                                 packet stress)
DR-10  All members of a chunk in one cycle give about 70      Missed target   Lanes issue any unblocked row; only spacings below the      ``top_latency`` (``make test-long``)
       cycles to the first result beat                                        adder depth are blocked; egress starts while copying
DR-11  2% faults spread over every group cost whole chunk     Missed target   None: the target names clean groups, and quotas keep        ``top_robustness`` (``make test-long``)
       attempts                                               if spread       faulty groups from taking their slots
DR-12  The tracker's group state had no free read port        Missed          Tracker-owned group-state memory with bypass; the           ``top_throughput`` (``make test-long``),
                                                              throughput      replicator keeps its own member masks                       ``make synth``
DR-13  Re-reading the result per member breaks one read per   Specification   Each egress port copies the chunk once into its result      ``top_shared_port``,
       chunk and holds the slot for the slowest port          deviation       queue and sends every member from that copy                 ``top_backpressure_long``
=====  =====================================================  ==============  ==========================================================  ==============================================

3. Second set of cases
======================

The cases found by reading the plan against the requirements are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
SR-1   A lost ``tlast`` merges packets past the 128-beat      Hang            Beats past the declared length are discarded until          ``ingress_*`` (two 64-beat packets),
       buffer and the port waits for ever                                     ``tlast`` and the packet is a length drop                   ``top_lost_tlast``
SR-2   A parent abort crossing a child's partial leaves that  Hang            Not built (tree mode); the parent abort must keep the       Not built
       child without a result                                                 child's slot waiting and resend its partial
SR-3   One errored result from the parent blocks a child's    Hang            Not built (tree mode); the parent must keep the result      Not built
       group for ever                                                         until every child acknowledges a good copy
SR-4   The parent timeout runs from allocation and gives up   Hang            Not built (tree mode); the parent timeout must run from     Not built
       before the parent can answer                                           the sending of the partial
SR-5   A held egress port stops a hit that needs no NACK,     Specification   Fixed: no packet waits for a NACK credit, and a refusal     ``top_held_port``, ``ingress_*``, ``egress_*``
       and the chunk times out for the other ports            violation       without one is answered by an all-chunks busy NACK
SR-6   A leaf reports saturation of its partial instead of    Wrong flag      Not built (tree mode); partials must skip the check and     Not built
       its final result                                                       result-write ops must make it
=====  =====================================================  ==============  ==========================================================  ==============================================

4. Model-checking counterexamples
=================================

The counterexamples of ``make model`` (section 4 of the model-checking document) are listed in the following table.
Each comes from a deliberately weakened setting of the models, and the built design uses the setting that passes.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
MC-1   No blocking: two ops to one row one cycle apart, the   Data            Lanes block ops to a bank row issued in the last two        ``acc_bank_*``, ``bank_sched_*`` (blocking),
       older contribution is lost                             corruption      cycles                                                      ``kay_acc_pipeline`` (block 0)
MC-2   Blocking of one cycle: ops two cycles apart lose the   Data            As MC-1                                                     ``acc_bank_*``, ``kay_acc_pipeline`` (block 1)
       older contribution                                     corruption
MC-3   Operand select inside the first adder stage with a     Data            Forwarding covers spacings 3 to 6, with a code-word         ``acc_bank_*`` (spacing sweep),
       two-entry history: ops six cycles apart read the old   corruption      history register for spacing 6                              ``kay_acc_pipeline`` (late history 2)
       word
MC-4   An aborted slot left in the CAM drops the resends as   Hang until a    The abort removes the slot from the CAM in the same         ``top_timeout_abort``, ``tracker_*``,
       late                                                   second timeout  tracker event (DR-7)                                        ``kay_chunk_protocol`` (abort hit)
=====  =====================================================  ==============  ==========================================================  ==============================================
