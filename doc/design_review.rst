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
       with fresh check bits; unwritten rows raise errors     corruption      is checked only where the word is the operand; result       rows), ``egress_*``, ``top_ecc_single``,
                                                                              copies with a double error are flagged                      ``top_ecc_acc_double``, ``top_ecc_result_double``
DR-4   A held egress port drops NACKs, so members never       Hang            NACKs are never dropped: a refusal with a NACK credit       ``top_held_port``, ``egress_*``
       resend                                                                 waits in the port's queue, one without a credit marks its
                                                                              group for an all-chunks busy NACK
DR-5   Teardown changed the generation, so in-flight members  Specification   Generation changes only at load; a draining group accepts   ``top_teardown``, ``tracker_*``
       were dropped as unknown group                          violation       hits and answers misses with a draining NACK
DR-6   A tree child times out while waiting for its parent    Hang            The waiting slot ends only by the parent's result or        ``tree_parent_timeout``, ``tree_parent_busy``,
       and can never finish the chunk                                         abort, or a local abort at the retry limit; the parent      ``tree_result_resending``, ``completion_tree*``
                                                                              timeout runs from the partial's send; results for chunks
                                                                              the child has completed are acknowledged again; a parent
                                                                              busy NACK resends the partial after the retry delay
DR-7   After a timeout abort, resends hit the aborted slot    Hang            The abort removes the slot from the CAM in the same         ``top_timeout_abort``, ``tracker_*``
       and are dropped as duplicates                                          tracker event; a hit on a full slot is late
DR-8   One downcast before the result buffer rounds a         Data            The result buffer holds fp32 and each egress port converts  ``top_formats``, ``top_saturate``,
       partial to fp8 and scales twice                        corruption      for its destinations; partials and results between engines  ``tree_chain``, ``tree_pair``
                                                                              are fp32 without scale
DR-9   Retirements and frees through the tracker need more    Hang, missed    Lane counts live outside the tracker; descriptors and       ``top_short_packets``, ``tracker_*`` (short-
       than one event per cycle and starve                    throughput      internal requests alternate                                 packet stress)
DR-10  All members of a chunk in one cycle give about 70      Missed target   Lanes issue any unblocked row; only spacings below the      ``top_perf_latency`` (``make test-long``)
       cycles to the first result beat                                        adder depth are blocked; egress starts while copying
DR-11  2% faults spread over every group cost whole chunk     Missed target   None: the target names clean groups, and quotas keep        ``top_perf_robustness`` (``make test-long``)
       attempts                                               if spread       faulty groups from taking their slots
DR-12  The tracker's group state had no free read port        Missed          Tracker-owned group-state memory with bypass; the           ``top_perf_throughput`` (``make test-long``),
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
SR-2   A parent abort crossing a child's partial leaves that  Hang            Fixed: a parent abort keeps the child's slot waiting,       ``tree_parent_abort_cross``,
       child without a result                                                 restarts its parent timeout and resends the partial         ``completion_tree*``
SR-3   One errored result from the parent blocks a child's    Hang            Fixed: the parent keeps the result until every child has    ``tree_errored_result``, ``tree_parent_errored``
       group for ever                                                         acknowledged it and replays it to a child that resends
SR-4   The parent timeout runs from allocation and gives up   Hang            Fixed: the parent timeout runs from the partial's send      ``tree_parent_timeout``
       before the parent can answer                                           and restarts at each resend
SR-5   A held egress port stops a hit that needs no NACK,     Specification   Fixed: no packet waits for a NACK credit, and a refusal     ``top_held_port``, ``ingress_*``, ``egress_*``
       and the chunk times out for the other ports            violation       without one is answered by an all-chunks busy NACK
SR-6   A leaf reports saturation of its partial instead of    Wrong flag      Fixed: partials skip the check and result-write ops make    ``tree_leaf_saturation``
       its final result                                                       it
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

5. Tree-mode exchange
=====================

The tree-mode rules were reviewed again before they were built, by a reviewer who had only the requirements and the plan.
The findings are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
TR-1   The child's acknowledgement is lost; the parent        Hang            The child acknowledges again every result for a chunk it    ``tree_dropped_ack``, ``tree_reset_leaf``,
       resends, the child has freed its slot and drops the                    has completed; a partial into a retained slot gets a        ``kay_tree_protocol`` (lost acknowledgement)
       result; the parent's slot is never freed                               replay; the parent's resends are limited
TR-2   Teardown of the tree: the leaf keeps resending to a    Hang, data      A draining refusal or the retry limit aborts the child's    ``tree_teardown_leaf``, ``tree_teardown_root``,
       draining parent; a stale partial enters the next job   corruption      chunk locally; packets between engines carry the tree       ``tree_parent_drain``, ``kay_tree_protocol``
                                                                              epoch and another epoch's packet is dropped                 (reload with a new epoch)
TR-3   Quota 2 everywhere: leaves hold their quotas in        Hang            The base chunk of a tree group's window may take a free     ``tree_quota2_errored``, ``tracker_*``
       waiting slots on different chunks and the root never                   slot beyond the quota
       gets both partials of any chunk
TR-4   A double-bit error in a stored partial or retained     Hang            A child aborts locally on an error in its own partial; a    ``tree_ecc_partial``, ``tree_ecc_retained``
       result sets tuser on every resend and the tree                         retained result is sent with the ecc_error flag and the
       retries for ever                                                       child accepts it and passes the flag on
TR-5   The parent's resend timer runs from allocation and a   Wrong counts,   The acknowledgement timer runs from the send and restarts   ``tree_link_held``, ``tree_retry_limit``,
       held link overflows the work queue with replays        stall across    at each resend; replays of one slot merge into one pending  ``completion_tree*``
                                                              ports           replay
=====  =====================================================  ==============  ==========================================================  ==============================================

6. Findings on the landed design
================================

A review of the first landed design found the cases in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
LR-1   A held egress port fills its four-item work queue,     Spec            Each port queues one slot reference per slot and keeps      ``top_held_port`` (open-group rate printed),
       and the replicator then holds the results of every     violation       group items as marks, so a request is taken at once         ``egress_*``
       group, including those with no member on that port
LR-2   The egress queues were sized without the queue model   Spec            The finite-buffer model applied (microarchitecture,         ``make test-long`` (highest queue fill printed)
       of the requirements                                    deviation       section 11); the depths stay
LR-3   The robustness run corrupted 2% of the faulty groups'  Missed target   The member models corrupt 2% of all offered packets; the    ``top_perf_robustness``,
       packets, 0.5% of all offered packets                   condition       every-member run is reported without a limit                ``top_perf_robustness_every``
LR-4   Uncorrectable errors were tested only in unit tests    Untested        Top-level tests flip bits in the arrays through the         ``top_ecc_single``, ``top_ecc_acc_double``,
                                                              path            testbench                                                   ``top_ecc_result_double``
LR-5   The default build missed 450 MHz by 4 ps in the        Missed target   The adder's stages were rebalanced                          ``make synth``, ``fp32_add``, ``acc_bank_*``
       fp32 adder, stage 1 to stage 2
LR-6   Aborts of many slots expiring together land later      Spec            The bound that holds for every slot expiring together is    ``top_abort_bound``, ``completion_*``
       than the stated bound                                  deviation       stated and tested (interface, section 5.6)
LR-7   All-chunks marks survive a LOAD, so a new context      Wrong NACKs     A LOAD clears the group's marks on every port               ``top_load_marks``, ``egress_*``
       inherits the old one's NACKs
LR-8   The tracker proof harness left ``desc_credited``       Unchecked       Connected, and the proofs rerun                             ``make formal``
       unconnected                                            input
LR-9   A run of acknowledgements queued in a lane behind a    Overflow        Header-only records and their decisions never enter the     ``bank_sched*`` (burst of header-only records)
       waiting packet overflows the lane's eight-entry FIFO                   lane FIFOs; the lanes drop them by the decision's opcode
LR-10  A LOAD in the cycles between a group's free and its    Lost status     LOAD is also refused for eight cycles after the group's     ``control*``, ``top_status_held``
       status marks clears the record before the status       packet flags    free
       packet has read it
=====  =====================================================  ==============  ==========================================================  ==============================================

7. Tree-model counterexamples
=============================

The counterexamples of the tree message model (``make model-tree``, tree section of the model-checking document) are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
TCE-1  A leaf's result and its replay are lost, the leaf      Hang            A result that finds no slot is acknowledged again only      ``make model-tree`` run ``tree_orphan``,
       aborts locally at its retry limit, the next replay                     when its chunk is done or before the window base; any       ``tree_reset_leaf``, ``tracker_*``
       finds no slot and is acknowledged, and the parent                      other such result is dropped as protocol, and the
       marks the chunk done while the leaf never has it                       parent's replay after the leaf's next partial delivers it
TCE-2  Without the epoch check a partial of the old job       Data            Packets between engines carry the tree epoch, and another   ``make model-tree`` run ``tree_stale``, ``tree_teardown_leaf``,
       enters the reloaded root's sum                         corruption      epoch's packet is dropped as unknown group                  ``tree_teardown_root``
TCE-3  A root that does not keep its result never recovers    Hang            The root keeps a tree chunk's slot and result until every   ``make model-tree`` run ``tree_no_retain``, ``tree_errored_result``,
       a lost one                                                             child has acknowledged it                                   ``tree_dropped_ack``
=====  =====================================================  ==============  ==========================================================  ==============================================

8. Reduction operators and contribution formats
===============================================

The plan's section on minimum and maximum reductions, block-scaled fp8, bf16 and fp16 contributions, fp16 results and the range flag was reviewed before design work by one reviewer who had the requirements, the plan and the released interface and microarchitecture documents.
The findings are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
OF-1   A minimum over 2.0 and 3.0 whose first arrival is      Data            A first-arrival op passes its own value through for every   ``top_minmax_sign``, ``top_minmax_formats``,
       written by adding -0 computes min(2.0, -0) = -0, so    corruption      operator: the bank sends it to the lanes as a sum with -0   ``tree_min_chain``, ``tree_max_chain``,
       every minimum over positive data and maximum over                      (microarchitecture, section 8.1)                            ``acc_bank*`` (first arrival per operator),
       negative data is wrong, one-member groups and tree                                                                                 ``fp32_add``
       partials included
OF-2   MX E4M3 +448 and -448 with scale 254 upcast to +inf    Spec            Finite values clamp to fp32's largest finite value at       ``top_range``, ``top_mx_formats``,
       and -inf and sum to NaN; two BF16 0x7F7F sum to inf    violation       upcast and in the accumulator, with the range flag          ``top_new_saturate``, ``upcast``,
       and give NaN in E4M3 with no saturated flag                            (microarchitecture, sections 7.3 and 8.2)                   ``fp32_add``, ``acc_bank*``
OF-3   A root's range flag is lost at a leaf whose            Spec            Result-write ops take the range flag from the parent's      ``tree_range_chain``, ``tree_range_pair``,
       result-write ops report only their own rows            violation       result header, and results and replays carry it             ``tree_range_parent``, ``completion_tree``
OF-4   An MX header whose ``tkeep`` misses a scale byte is    Wrong counter   The keep rule covers the scale bytes                        ``top_format_faults``, ``ingress``
       counted as a length fault
OF-5   An extra upcast stage for MX only lets an MX row and   Data            One fixed lane depth for every format, asserted by the      ``bank_sched*`` (format mix),
       an E4M3 row picked a cycle apart reach the rotator     corruption      bank scheduler checker                                      ``top_mixed_formats``
       together
=====  =====================================================  ==============  ==========================================================  ==============================================

9. Exact accumulation
=====================

The plan's section on exact accumulation of E5M2 sums in slot pairs was reviewed before design work by one reviewer who had the requirements, the plan and the released interface and microarchitecture documents.
The findings are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
ER-1   Final ops take two conversion stages and result-write  Data            Every op that writes the result slice or reports a row,     ``acc_bank*`` (final and result-write ops at
       ops none, so a final op and a result-write op issued   corruption,     result writes included, passes through the three            every spacing), ``tree_exact_leaf_results``
       two cycles apart to one bank write the slice and       hang            conversion stages (microarchitecture, section 8.4)
       report their rows in the same cycle, and a lost row
       report never frees the slot
ER-2   A root with FP32 output sends 61,440 to a leaf with    Spec            Every engine of an exact tree has one output format,        ``tree_exact_chain``,
       E5M2 non-saturating output, whose members get          violation       carried in the out_fmt field of results between engines,    ``tree_exact_format_mismatch``, ``ingress``
       +infinity against 57,344 for one rounding                              and a mismatch is dropped as format
ER-3   A leaf rounds 256 + 2^-16 to 256 and the root adds     Spec            The tree target is restated per engine: the correctly       ``tree_exact_chain`` (ties at each level,
       2^-16 and rounds to 256 again, while the exact total   violation       rounded exact sum of its members' contributions and its     shuffled orders)
       is 256 + 2^-15, so "rounded once" cannot hold in a     (target         children's rounded partials, computed level by level by
       tree                                                   cannot hold)    the reference
ER-4   An exact group with quota 1 needs a pair and is        Hang            LOAD refuses the exact flag with a quota below two, and a   ``top_exact_registers``, ``tracker_*`` (pair
       refused busy for ever                                                  miss is busy when the slots in use plus two exceed the      and quota), ``top_exact_busy``
                                                                              quota
=====  =====================================================  ==============  ==========================================================  ==============================================

10. Reduce-scatter and all-gather
=================================

The plan's section on reduce-scatter and all-gather with strided chunks was reviewed before design work by one reviewer who had the requirements and the plan.
The findings are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
CR-1   A reduce-scatter job aborts chunk 10, the group is     Data            Chunks are not renumbered per job: as for allreduce, the    ``top_coll_teardown`` (each collective torn
       reloaded with chunks numbered from 0, and a stale      corruption      host loads each job's base past the previous job's chunk    down and reloaded, stale resends dropped as
       resend of the old chunk 10 is added to the new one                     numbers, so a stale resend falls before the base and is     late, every result checked)
       while the real contribution is dropped as duplicate                    dropped as late (interface, section 5.9)
CR-2   An all-gather owner's contribution with ``tuser`` on   Hang, lost      An all-gather contribution with a clean, matching header    ``top_gather_faults`` (each fault kind, each
       a payload beat is dropped silently; no slot, timeout   throughput      that is dropped for ``tuser`` on a later beat, length or    beat, counters, credits exhausted behind a
       or NACK exists, and the group's window stops at that                   keep is answered at once with an abort NACK that takes a    held port), ``top_perf_gather_corrupt``,
       chunk                                                                  NACK credit and no slot; a flagged header beat is left to   ``ingress``, ``tracker_*``, ``egress_*``
                                                                              the member's resend time
CR-3   With N = 3 the owner list "r, r + N, ..." continued    Contradiction   The owner is c mod N of the 16-bit chunk number, and each   ``top_coll_wrap`` (N = 3 and N = 8 across
       past 65,535 gives chunk 0 to rank 1 while c mod N      (hang,          member's list restarts at the wrap                          65,535 to 0, both collectives), ``owner``
       gives rank 0, so contributions after the wrap are      misdelivery)                                                                (every chunk at every N)
       dropped as rank faults
CR-4   All-gather at exactly line rate with random gaps       Missed target   The target scenario sends exactly one chunk per member in   ``top_perf_gather`` (the paced scenario),
       leaves a backlog at the end of the window on about a   (seed           every 136-cycle period at a random offset; random gaps at   ``top_perf_gather_gaps`` (reported without
       third of the seeds, under 97% delivered                dependent)      line rate are reported without a limit                      a limit)
CR-5   All-gather of BF16 0x0001 is flushed to +0 with the    Contradiction   Bit-for-bit return covers E4M3, E5M2 and FP16; BF16         ``top_gather_round_trip`` (every format,
       range flag, against the promise that every finite                      outside fp32's normal range is flushed or clamped with the  BF16 at both range edges, NaN codes, signed
       element comes back bit for bit                                         range flag, and NaN returns as the format's NaN             zeros)
=====  =====================================================  ==============  ==========================================================  ==============================================

Two further cases were found while the feature was built.
An all-gather chunk is completed by the decision that accepts its single contribution, whose op writes the result buffer and reads no accumulator word, so no timeout or uncorrectable accumulator error can abort it.
The replicator's rule that sends an all-gather abort NACK to the owner alone is therefore reached only by the replicator's unit test (``egress_*``) and its checker, never from the ports, and the top-level test of a double-bit error in an all-gather chunk (``top_coll_ecc``) checks the flagged result to every member instead.
Allreduce packets were first judged three cycles later than in release 1.3, because every packet waited for its owner, and the changed timing let ``tree_reset_leaf`` fall into the quota cycle of TR-3 and fail; only reduce-scatter and all-gather packets now wait for the owner, so allreduce keeps its released timing and the test passes again.

11. Second tree
===============

The plan's section on a second tree per group, which bypasses failed links, was reviewed twice before design work with only the requirements and the plan.
The first reading found ST-1 and ST-2 before it stopped, and a second reading of the fixed plan found ST-3 to ST-5.
The findings are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
ST-1   Child X's second link and child Y's first link are     Livelock, lost  Abort NACKs to the child engine of a port with a second     tree_second_split, tree_child_link_abort_held,
       dead. The parent aborts chunk c for Y's missing        chunks          port carry a held flag, set from the slot's rank bitmap     tree_parent_link_held_flag, and the two-link
       partial, X toggles onto its dead link on that abort                    that the tracker hands on with the abort, and such a port   tree model (``make model``, configuration
       and Y onto its good link on its timeout. Attempt 2                     carries exactly one child engine. Only a parent timeout or  links_no_held)
       then misses X, its abort moves both back, and every                    an abort with the held flag clear toggles (interface,
       attempt misses one partial until the local aborts.                     section 5.10.2)
       Any unrelated abort can likewise move a healthy child
       onto a dead link or undo the host's LINK command
ST-2   The up link fails with chunks 1 and 2 lost on it. The  Livelock until  A group does not toggle again within one parent timeout of  tree_child_link_holdoff, completion_link, the
       abort of chunk 1 toggles the group to the second link  the retry       a toggle or LINK command, so it toggles at most once per    proof kay_completion_link.holdoff, and the
       and the scanner resends chunk 2 there. The parent's    limit           parent timeout                                              two-link tree model (links_no_hold_off)
       abort of chunk 2, sent before that resend arrived,
       finds chunk 2's last send on the current link and
       toggles the group back onto the failed link
ST-3   The down link fails, the child toggles, and its        Lost chunk      Partials carry a two-bit link generation, incremented at    tree_second_stale,
       resends on the second link move the parent's port bit  (tree error     each toggle and LINK command. The parent moves its port     tree_parent_link_replay_port, the port-bit
       there. A partial sent on the old link before the       and local       bit only on a partial of its stored generation or newer,    properties of the kay_chunk_tracker proofs,
       toggle arrives late and moves the bit back, so         abort)          and acknowledgements never move it                          and the two-link tree model (links_no_gen)
       results and replays leave on the failed link again,
       the child toggles back after its timeout, and the
       retained life runs out
ST-4   The up link fails while only acknowledgements are in   Tree error      An acknowledgement sent again for a chunk that the child    tree_second_acks_only, tree_child_link_reack,
       flight. The results arrive on the working way down,    with one link   has completed or no longer tracks leaves on both parent     and the two-link tree model (links_reack_one)
       the child's acknowledgements are lost, every           working         ports (interface, section 5.10.3)
       acknowledgement-timer resend is acknowledged again on
       the failed link, and nothing toggles, so the parent
       ends the chunk as a tree error
ST-5   Parent timeout 1,000, child parent timeout 1,150,      Local abort     In a group with a second parent port only parent timeouts   tree_second_healthy, tree_second_chain,
       round trip 100 and retries 2. Child 1's link fails     with one link   and aborts with the held flag clear count against the       tree_child_link_busy,
       both ways, the parent's aborts reach healthy child 2   working         retry limit, and a waiting slot ends locally after          tree_child_link_time_bound, and the two-link
       twice with the held flag set before child 1's                          (retries + 1) parent timeouts from its first send. The      tree model (links_count_all)
       switched partial arrives, and child 2 ends the chunk                   timing rules for trees of several levels and the retained-
       locally. Busy NACKs while retained slots hold the                      life rule are stated with recommended settings (interface,
       parent's quota count in the same way, and a child                      section 5.10.6)
       under a switching intermediate times out on its
       healthy link
=====  =====================================================  ==============  ==========================================================  ==============================================

The two-link tree model found one more case before the RTL was built (LCE-6 in Kayes-INR Model Checking, section 8.6).
When the current link fails up while a child's acknowledgement is in flight and then fails down, the completed child sends nothing more, and acknowledgement-timer replays that follow the port bit stay on the dead link until the retained slot ends as a tree error.
Replays to a child with a second port therefore leave on both of its ports (interface, section 5.10.4), which ``tree_second_ack``, ``tree_parent_link_replay_port`` and the model configuration links_replay_one cover.

12. Partials voided by the parent's result
==========================================

A partial resend that waited at a held parent port was copied after the parent's result had overwritten the slot's result buffer, and the slot's one request at a time held the members' results behind it.
The mend (interface, section 5.8, step 2) was reviewed before it was built, with only the requirements and the documents, and the findings are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
PV-1   A resend whose copy is done waits behind a packet at   Data            Each partial job keeps a void bit, set while it waits       egress_* (voided partials at a held port),
       a held parent port. Its copy is reported, the slot is  corruption      from any cycle in which its slot's ``partial_void`` is      tree_held_uplink, tree_held_uplink_default
       freed and allocated again, which clears                                set, so a stale job is removed without a packet
       ``partial_void``, and the job then sends the old
       chunk's partial, copied after the result
PV-2   The voided partial's copies are reported in the cycle  Data            The sequence bit is stored with the owed ports at the       completion_tree (void_alone, void_passed),
       that the slot's next request is taken, before its      corruption      request's stage, and a report granted in or before that     egress_* (stage timing sweep)
       ports are recorded, and the report carries the new                     stage carries the earlier bit, which completion ignores
       sequence bit, so the slot is freed before the                          once the next request is picked
       result's copies are made
PV-3   A parent timeout makes a second resend due while the   Data            Completion picks no partial for a slot whose                completion_tree (void_crossing), the completion
       first waits; the result voids the first and the        corruption      ``partial_void`` is set, and only a result or an abort      checker
       second is pushed into the same queue                                   passes a voided partial
PV-4   A double-bit error in the voided partial's copy,       Wrong flag      A voided partial's copy reports no ``copy_taken_ecc``, so   egress_* (errored voided partial)
       which the result then overwrites, flags the good                       its error is counted but never reaches the chunk
       result and every replay of it
PV-5   A local abort asked at the retry limit crosses a       Hang of the     The tracker applies a forced abort only to a full or        tree_cross_* (section 13)
       result already in the tracker's pipeline, so the       child's window  waiting slot, and completion holds the slot and sends
       result is acknowledged and the abort takes the slot                    the result (section 13)
PV-6   A voided partial owed at a held uplink holds back the  Tree error at   The voided partial's owed ports are set aside at the next   completion_tree (void_passed), egress_* (held
       slot's next reports, so a retained slot's replays      a child         request's stage and hold back only the slot's free          parent port with voided partials)
       wait for the uplink, and its children run out of time                  (``partial_owed``)
PV-7   A partial header that is presented but held when the   Wording         The rule names a partial whose header has not started to    None
       result is accepted must still leave                                    leave
=====  =====================================================  ==============  ==========================================================  ==============================================

13. Local aborts against the parent's result
============================================

A local abort asked for a waiting slot at its retry limit could meet the parent's result in the tracker's pipeline, so the result was acknowledged and the abort then took the slot that held it, and the members never got the result while the parent held the chunk as done.
The mend (interface, sections 5.8 and 8) lets the tracker's order decide: the tracker applies a forced abort only to a full or waiting slot, and completion takes the slot to holding at an accepted result whatever local abort it has asked.
The plan was reviewed against the documents and the RTL before the bench and proof changes were made, and the findings are listed in the following table.

=====  =====================================================  ==============  ==========================================================  ==============================================
Id     Failing case                                           Severity        Fix                                                         Test or run
=====  =====================================================  ==============  ==========================================================  ==============================================
LA-1   The completion bench's void-abort case lands the       Wrong test      The bench's tracker model drops a forced abort whose        completion_tree, completion_tree_race
       tracker's abort after the accepted result, an order                    allocation has taken its result, and the case expects the
       the tracker no longer makes, and its tracker model                     result to win
       lands every forced request
LA-2   The tracker bench expects a forced abort to take a     Wrong test      The model leaves a holding slot alone, and the case shows   tracker_default and the other tracker_* runs,
       holding slot                                                           the abort dropped and the chunk completed                   tracker_abort_result
LA-3   The completion tree property for a holding slot still  Weak proof      a_holding_leaves allows only the written rows, and          kay_completion_tree.slots2,
       allowed the tracker's abort, so the proof stated the                   a_result_holds states that the result wins over an asked    kay_completion.tree
       old rule                                                               abort
LA-4   A request already in the abort arbiter's output        Wording         Completion withdraws only a request it has not picked, and  tree_cross_* (both classes in every sweep)
       registers cannot be withdrawn and can reach the                        the tracker's order decides the rest (microarchitecture,
       tracker before the result, so both orders occur                        section 5.2)
LA-5   When the result wins, no tree error is counted, and    Wording         Interface section 5.8 states that the chunk then goes on    tree_cross_ecc (counters and GROUP_REC per
       an uncorrectable error in a resent partial's copy                      with no abort NACK and no tree error, and the record's      chunk)
       does not set the group's ecc_error flag                                flags are those of a completed chunk
LA-6   An abort that wins completes the chunk only through    Timing rule     None; this holds for every local abort after the parent's   None
       the parent's replay, which needs the parent's                          result, and rule 2 of interface section 5.10.6 gives the
       retained slot to outlive the child's drain, the                        retained life
       members' resend and the new partial's round trip
LA-7   The microarchitecture (5.1.1, 5.2), formal.rst 2.9,    Wording         Updated with the mend                                       None
       the interface's section 8 and the known issues
       described the old rule
LA-8   The expiry of the busy delay at the retry limit was    None            Not a case: a busy NACK that arrives at the limit aborts    None
       named as a cause missing from the plan's list                          at once, so no busy delay runs at the limit, and with a
                                                                              second parent port the delay's expiry is not counted
LA-9   No test made a local abort meet an accepted result     Test gap        Sweeps of the result's arrival across the abort for every   tree_cross_* (eleven tests)
                                                                              cause, with and without second parent ports, at the
                                                                              reduced and default builds
LA-10  Completion ignores an abort event that names a         Unflagged       Checker assertions on both sides                            a_abort_holding, a_result_not_aborted
       holding slot, so a tracker that sent one would go      fault                                                                       (completion checker), a_abort_not_held
       unseen                                                                                                                             (tracker checker)
=====  =====================================================  ==============  ==========================================================  ==============================================
