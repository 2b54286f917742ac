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
KI-6   Coverage is not part of CI              ``make coverage`` builds and runs its Verilator models in about
                                               14 to 35 minutes on this machine, so it runs outside the
                                               per-landing checks; no threshold is enforced yet, the SECDED mask
                                               functions need an exclusion, the tree and completion tests are
                                               not in its selection, and the unit testbenches of the bank and
                                               the lanes do not build in Verilator 5.052 (doc/verification.rst)
KI-13  Tests that fail only in the Verilator   Every top-level test in the coverage run fails there on
       coverage models                         ``a_blocked_1``/``a_blocked_2`` of the bank-scheduler checker or
                                               ``a_hold`` of the port assertions, and ``ingress_buffer_random``
                                               takes 15 tree packets where its model expects 14; the simulator
                                               passes all of them with the same assertions; the cause, a
                                               difference in sampling or in random sequences, is not found
KI-7   Egress idle cycles with PORTS 3, 5,     Each 16-row copy waits up to PORTS-1 cycles for its first slice,
       6 or 7                                  leaving 1 to 4 idle cycles per 17-beat packet at egress
KI-9   Paths between units of the default      ``make synth`` times each repeated unit alone and the top level
       build are timed only in the reduced     with those units as black boxes, so a path from one unit's
       build's layout                          register into another unit's logic is timed in ``make pnr``'s
                                               whole reduced build only
KI-10  A leaf's parent link carries four       A partial or a result between engines is fp32, 65 beats for a
       times the member traffic per chunk      2,048-element chunk against 17 for E4M3, so a leaf whose members
                                               send at line rate on several ports can fill its parent link;
                                               the engine holds the partials in their slots meanwhile and
                                               accumulation goes on, but the tree's rate is that of the link
KI-11  A child can be left without a result    When the parent reaches its retry limit on a retained result,
       after the parent's retry limit          it frees the slot and marks the chunk done; a child that never
                                               received the result then has its partials dropped as late and
                                               aborts the chunk locally on every attempt until the tree is
                                               loaded again (the tree error is counted and interrupts); the
                                               retry limit and timeouts must cover the longest link outage
KI-12  Control unit holds a second copy of     Host reads of the per-group counters use their own copy of each
       the per-group counter memory            counter RAM so that a read never delays an event; this doubles
                                               that memory
=====  ======================================  ==================================================================
