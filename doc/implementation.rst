==============================
Kayes-INR Implementation Flow
==============================

1. Design
=========

``kay_inr`` is taken from RTL to a routed layout in ASAP7 at one clock of 450 MHz (2,222 ps).
Synthesis maps the RTL onto the RVT standard cells of the slow corner and onto the platform's 1R1W register-file macros.
The layout runs the stock OpenROAD-flow-scripts on the synthesized netlist, with the slow (WC) and fast (BC) corners.
The routed netlist is then proved equivalent to the RTL, and the synthesized netlist is simulated with the top-level testbench and from an unknown start state.
The tools that run each step, and their versions, are listed in ``tools/README.rst``.

The flow has two make targets, listed in the following table.
Neither runs in CI.

=============  ===========================================  ==========================
Target         Steps                                        Results
=============  ===========================================  ==========================
``synth``      Synthesis of the default build               ``build/syn/summary.txt``
``pnr``        Synthesis, layout, equivalence and netlist   ``build/pnr/summary.txt``
               simulation of the reduced build
=============  ===========================================  ==========================

The files of the flow are listed in the following table.

===========================  ========================================================
File                         Content
===========================  ========================================================
``syn/kay_inr.sdc``          Clock and port delays, read by synthesis and layout
``syn/config.mk``            OpenROAD-flow-scripts settings for ASAP7
``syn/report_corners.tcl``   Slack per corner and nets without wires, after routing
``rtl/kay_ram_1r1w.v``       RAM wrapper, macro tiles for synthesis
``dv/models/*.v``            Simulation models of the register-file macros
``dv/unit/ram/``             Random test of the wrapper in every tile shape
``dv/unit/gate_reset/``      Reset check of the netlist from an unknown state
``tools/flow.mk``            Make targets and tool commands
===========================  ========================================================

2. Constraints
==============

The clock ``clk`` has a period of 2,222 ps with no uncertainty.
Every other port has a minimum and a maximum delay against ``clk``, as listed in the following table.
The neighbouring logic is taken to run on the same clock and to use a quarter of the period on its side of each port.

========  ===========  ===========  ==============================================================
Ports     Min (ps)     Max (ps)     Reason
========  ===========  ===========  ==============================================================
Inputs    50           555.5        Fast clock-to-output of a neighbouring register, quarter period
Outputs   -40          555.5        Receiver hold time of 40 ps, quarter period
========  ===========  ===========  ==============================================================

There are no false paths, multicycle paths or other exceptions.
Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

3. Memories
===========

Every array sits behind ``kay_ram_1r1w``.
When the macro ``KAY_RAM_MACROS`` is defined, which only the synthesis flow does, an array of more than 4,096 bits is built from the ASAP7 register files ``fakeregfile_*``, and a smaller one stays in flops.
Without the macro every array is the behavioural model, which the lint, test and coverage runs use.
The ports and timing are the same in both forms: the read is registered, and a read of the address written in the same cycle returns the old word.

The tile is chosen from the depth as listed in the following table.
Columns of tiles cover the width, and the spare bits of the last column are written with zero and never read.
Banks of tiles cover a depth above 64 words, and a registered bank select, loaded with the read, picks the output word.
The write mask of every tile is tied high.

============  ===============  ==========================
Depth         Tile             Tile area (um x um)
============  ===============  ==========================
1 to 32       32 x 46          6.08 x 16.80
above 32      64 x 64          8.36 x 28.00
============  ===============  ==========================

The platform's 128 x 64 register file is not used.
In the first three layouts the router left 684, 468 and 723 faults on M4, all in the corner where these tiles were placed and none near the smaller tiles, although the tiles were moved off the core edge and spaced further apart each time.
Their M4 straps end 24 nm from the pins on the tile edge, where those of the smaller files end 72 nm away, and the wires into the pins broke the end-of-line and spacing rules of M4.

The register files have abstracts and a typical library only.
The same library is used at both corners, and the merged GDS leaves them empty.
Their behaviour on a read of the address written in the same cycle is not given by the platform.
The simulation models return the old word, and the wrapper relies on it.

The arrays of the two builds and their tiles are listed in the following table.

============================  ==========  ===================  =========  ====================  =========
Array                         Instances   Default build        Tiles      Reduced build         Tiles
============================  ==========  ===================  =========  ====================  =========
Accumulator                   PORTS       128 x 4,992          156        64 x 1,248            20
Result-buffer slice           PORTS       128 x 4,992          156        64 x 1,248            20
Packet buffer way             4 PORTS     32 x 1,024           23         32 x 256              6
Egress result queue way       4 PORTS     32 x 1,024           23         32 x 256              6
Group context                 1           256 x 649            44         256 x 97              8
Tracker group state           1           256 x 95             8          256 x 95              8
Replicator member masks       1           256 x 576            36         256 x 24              4
Completion records            1           64 x 46              flops      8 x 46                flops
Completion deadlines          1           64 x 25              flops      8 x 25                flops
============================  ==========  ===================  =========  ====================  =========

4. Synthesis
============

Synthesis reads ``rtl/kay_inr.f`` with ``KAY_RAM_MACROS`` defined and the build's parameters, the RVT libraries of the slow corner (SS, 0.63 V, 100 C), the register-file libraries, and the technology, cell and macro LEF for its wire estimate.
The platform's cells that layout refuses (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are not used.
Registers keep the polarity of the RTL, so that the equivalence check can pair them.
The netlist is flat.

On the 24 GB machine, which other jobs shared, one run of the whole default build was ended by the kernel for lack of memory twice, at about 11 GB, and so was a run of the top level with only the banks cut out, at 9 GB.
``make synth`` therefore synthesizes the repeated units alone, one run after another, and then ``kay_inr`` with those units as black boxes, all with the same constraints.
The whole is counted as the top level plus each unit as many times as the default build holds it.
The ports of one kind differ only in constants that select their rotation phase, so the units of port 0 are counted for all eight.
The reduced build of ``make pnr`` is synthesized whole.

Two slack figures are reported.
The layout estimate times the netlist with estimated wires, clock tree and port buffers, and is the figure that synthesis builds for.
The ideal-clock figure times the netlist with wires by fan-out alone and before any repair, so that nets of high fan-out which layout buffers show as large misses.
Layout gives the slacks that count, and is run on the reduced build only.

The results of ``make synth`` with the RTL of the second tree, the voided partials, the reserved-opcode rule and the local aborts that yield to the parent's result are listed in the following table.
The run was on commit ``29f33fc``, whose RTL is that of every later commit.

======================  ==========  ==========  ===========  ======  ===============  ==========
Run                     Instances   Cells       Registers    Tiles   Area (um2)       Slack (ps)
======================  ==========  ==========  ===========  ======  ===============  ==========
``kay_acc_bank``        8           624,819     130,625      312     160,450          +18
``kay_bank_sched``      1           554,035     74,635       0       74,440           +9
``kay_ingress``         8           12,877      3,370        0       1,874            +70
``kay_egress``          8           122,319     19,399       92      24,047           +7
``kay_inr`` (the rest)  1           631,940     114,486      932     193,312          +29
Whole                               7,266,095   1,416,273    4,164   1,758,725        +7
======================  ==========  ==========  ===========  ======  ===============  ==========

The slack is that of the layout estimate, and every run meets the clock.
The paths between units have +125.6 ps, from ``rst_n`` to ``m_axis_tvalid[0]``, and the rotation phase paths +1,038.3 ps (section 5).
The run took 8 min 17 s with four threads, while simulations ran on the other cores of the 8-core machine, and peaked at 6.9 GB, as ``/usr/bin/time -v`` measured the whole target.
Against release 1.4 the top level grew by 74,727 cells, 14,545 registers and 28 register-file tiles, of which 6,893 cells and 843 registers came after the first synthesis of the second tree on commit ``1be2061``, with its four later changes, the per-slot sequence, void and owed bits of completion and the replicator, and the local-abort rule, whose 685 cells were not sorted by kind.
Each egress grew by 1,389 cells for the second tree, the partial bit, the per-job void bits and the copy tag of a partial, and each ingress by 227 cells.
The top level's worst path now runs from ``lookup_req_valid`` of port 1's ingress to a read address of the group table's context tiles, with 29 ps to spare.
The ingress's worst path, from the head pointer to ``rec_range``, has 70 ps to spare, where the run on ``1be2061`` gave 321 ps to ``rec_out_fmt``. The path was not examined further.
The banks, the bank scheduler and the egress keep their worst paths.

The results of ``make synth`` with the RTL of release 1.4, which adds reduce-scatter and all-gather groups to release 1.3, are listed in the following table.
The run started on commit ``b553b87``, and the one later change of the RTL, to ``kay_ingress.v`` in commit ``1ae5eef``, was in place before the ingress and top-level runs began, while the bank and bank scheduler runs hold no ingress logic, so every run of the table is that of the release RTL.

======================  ==========  ==========  ===========  ======  ===============  ==========
Run                     Instances   Cells       Registers    Tiles   Area (um2)       Slack (ps)
======================  ==========  ==========  ===========  ======  ===============  ==========
``kay_acc_bank``        8           624,819     130,625      312     160,450          +18
``kay_bank_sched``      1           554,035     74,635       0       74,440           +9
``kay_ingress``         8           12,650      3,313        0       1,842            +148
``kay_egress``          8           120,930     19,225       92      23,938           +3
``kay_inr`` (the rest)  1           557,213     99,941       904     176,701          +27
Whole                               7,178,440   1,399,880    4,136   1,740,983        +3
======================  ==========  ==========  ===========  ======  ===============  ==========

The slack is that of the layout estimate, and every run meets the clock.
The runs of the table and the timing of section 5 took 41 min 8 s on an 8-core machine that the simulations of other jobs loaded to 40 to 50 runnable processes, and peaked at 6.8 GB of resident memory, as ``/usr/bin/time -v`` measured the whole target.

Against release 1.3 (commit ``8087eb3``), the whole grew by 10,788 cells and 1,476 registers.
Each ingress gained 1,177 cells and 148 registers, most of them the owner's reciprocal table, its two partial products and its multiply back (microarchitecture, section 4.2), and its worst path, from the lookup response pointer to the pending entries, has 148 ps to spare against 220 ps.
The top level gained 1,234 cells for the collective in the group table, the LOAD checks, the owner in the completion records and the replicator's owner masks, and its worst path, the lookup arbiter's path to a group-context register file, has 27 ps to spare against 5 ps.
The bank scheduler's worst path, a lane's ``s1_way_reg`` through the element decode into the upcast's range flag, did not change in logic and has 9 ps to spare against 14 ps, so its estimate moved with the rest of the netlist.
The banks and the egress keep their release 1.3 worst paths and slacks.

Release 1.3 had grown from release 1.2 as the following paragraphs describe.

Against release 1.2 (commit ``e529aeb``), the whole grew by 3,021,424 cells and 611,619 registers, and the register-file tiles stayed at 4,136.
Nearly all of the growth is in the eight banks, each of which grew by 376,552 cells and 76,353 registers.
Each of a bank's 128 lanes gained a grid converter, a 62-bit adder with its state, three conversion stages, a 64-bit operand select and the decoders, encoders and correction registers of the second array half, about 2,900 cells and 600 registers (microarchitecture, section 8).
The two array halves take as many tiles as the single array they replace.
The tracker's pair search and two-slot quota cost the top level 7,261 cells.
The top level's worst path is still the lookup arbiter's path to a group-context register file, which had 55 ps to spare in release 1.2 and has 5 ps now, although no logic on it changed, so the estimate of that path moved with the rest of the netlist.
The tracker's own worst path, the window advance into the group-state memory, has 34 ps to spare in a run of the tracker alone, against 83 ps for the release 1.2 tracker in the same run, and the two-slot quota arithmetic is the difference.
The egress, whose output-format field adds a multiplexer input to the header, keeps its release 1.2 worst path, the output scale of a copy token into the exponent adders of the 128 downcast lanes, with 3 ps to spare, and a copy of the scale per group of lanes would give it margin.

The bank's worst path is now stage 2 of the exact adder, the upper 41 bits of the count added with the carry of stage 1, with 18 ps to spare.
Every other path of the bank, the fp32 lanes, the forwarding select and the saturation check included, has more slack than this.

The paths with the least slack of each run of release 1.4 are listed in the following table, for the designers of the units.

======================  ==================================================================  ==========
Run                     Path                                                                Slack (ps)
======================  ==================================================================  ==========
``kay_acc_bank``        ``u_exact_add.s1_b_upper_reg`` of a lane through the upper count    +18
                        add into ``u_exact_add.s2_total_reg``
``kay_inr``             ``lookup_req_valid`` of one ingress through the lookup arbiter to   +27
                        the read address of a group-context register file
``kay_bank_sched``      a lane's ``s1_way_reg`` through the element decode, the exponent    +9
                        add and the OR over the lanes into the upcast's ``out_range_reg``
``kay_egress``          ``u_copy.token_reg`` to ``s1_sticky_reg`` of a downcast lane         +3
``kay_ingress``         ``resp_ptr_reg`` through the pending-entry write enables to         +148
                        ``entry_children_reg``
======================  ==================================================================  ==========

Paths that cross a port of a unit are timed on the whole netlist, as described in section 5.

5. Paths between units
======================

A unit run gives each of its ports a quarter of the period, and the ``kay_inr`` run times the top level up to the black boxes with guessed times at their pins.
A path from a register in one unit through the logic of the top level or of another unit is therefore timed in none of these runs.
``make synth`` ends with a timing run of the whole default netlist for such paths.

The top netlist and one netlist of each unit are linked into a netlist of 7.27 million cells, which is timed as written at the slow corner with ``syn/kay_inr.sdc``.
Every port of a kind holds the netlist of port 0, whose logic differs from that of the other ports only in the constants of the rotation phase.
A path between units runs through a load pin of a net at a unit port, on the other side of the port from the driver of the net.
The worst such path must have a slack of 0 or more, or the target fails.
It fails as well when a line of the timing report cannot be read or a part of it is missing.

The timing takes clocks as ideal and estimates wires from the cell area, as the ideal-clock figure of section 4 does.
Synthesis leaves the buffer trees of heavy nets to layout, so every net over the capacitance limit of its driver is timed as an ideal net.
The delay of the trees that layout builds on those nets is not counted.
The cells are timed as synthesis sized them, which is stricter than the layout estimate.
The worst path of the whole netlist misses by 507.7 ps in this timing (815.4 ps in release 1.4), while every run of section 4 meets the clock by the estimate.
A timing with OpenSTA would need about 18 GB, and one synthesis run of the whole design with its units kept as modules passed 10 GB before it was stopped, so neither is used.

The timing also reports the worst path that starts at a copy of the rotation phase counter, wherever it ends.
The results of the run on commit ``29f33fc`` (section 4) are listed in the following table.

====================================  ======================================================================
Result                                Value
====================================  ======================================================================
Nets at unit ports                    146,622
Load pins across unit ports           548,675
Nets timed as ideal                   1,496
Worst path between units              +125.6 ps, met
Start point                           ``rst_n``
End point                             ``m_axis_tvalid[0]``
Worst path from a phase counter       +1,038.3 ps, to ``g_port[0].u_egress.u_copy.alloc_ptr_reg``
Run time                              136 s
Peak resident memory                  6.9 GB
====================================  ======================================================================

The results of ``make synth`` with the RTL of release 1.4 (section 4) are listed in the following table.

====================================  ======================================================================
Result                                Value
====================================  ======================================================================
Nets at unit ports                    146,401
Load pins across unit ports           539,976
Nets timed as ideal                   1,337
Worst path between units              +246.0 ps, met
Start point                           ``rst_n``
End point                             ``u_replicator.g_port[6].u_port.work_slot_reg``
Worst path from a phase counter       +943.1 ps, to ``g_port[3].u_egress.u_copies.store_reg``
Run time                              227 s
Peak resident memory                  6.8 GB
====================================  ======================================================================

Release 1.3 (commit ``8087eb3``) had +256.2 ps between units on the same path, and +846.0 ps from a phase counter.
The new path of release 1.4 between units, from the tracker's ``desc_ready`` through an ingress's fault transfer to the free list of its packet buffer, has at least that slack, as every path between units does.

The release 1.2 run on commit ``e529aeb`` had +284.7 ps between units, from the lookup request pointer of one ingress port to the read enables of the group-context register files, and +608.6 ps from a phase counter.
The release 1.1 run on commit ``4ab8492`` had +66.7 ps, from ``rst_n`` to the replicator's work register.
In this run the worst path again starts at ``rst_n`` and reaches the replicator's work register through an egress port's ``work_ready``, and the lookup path now has more slack than it.
No path into ``kay_completion`` is among them.

The paths between units that missed the clock are listed in the following table, with their slack before any change.

==================================================================  ===========  =========================================
Path                                                                Slack (ps)   State
==================================================================  ===========  =========================================
``head_ptr_reg`` of one ingress through ``desc_valid``, the         -434.4       Fixed in ``de43672``. The records are
tracker's descriptor arbiter and ``desc_ready`` of a second                      registered at the input of
ingress, whose ``rec_valid`` follows it, into a record FIFO of a                 ``kay_bank_sched``. Decisions follow a
bank-scheduler lane                                                              taken descriptor by four cycles or more,
                                                                                 so a record still reaches its lane first.
``head_ptr_reg`` of one ingress through ``desc_valid`` and the      -105.2       Fixed in ``c1e6b65``. A skid register
tracker's arbitration (``abreq_ready``) into the abort pick of                   takes the abort pick made while the
``kay_completion`` (``abreq_alloc_reg``)                                         tracker stalls, and ``abreq_ready``
                                                                                 enables only the output register. The
                                                                                 arbiter advances on registered state,
                                                                                 a burst of aborts is not slowed, and
                                                                                 the bound of interface section 5.6
                                                                                 holds.
``phase_reg`` of the rotation phase, through its fanout of 62 and   -15.9        Fixed in ``833daba``. Each lane, each
an inverter with a fanout of 126 into each egress port, to the                   egress port and each of the two
copy store of ``kay_egress`` (``u_copies.store_reg``)                            rotators has its own phase counter,
                                                                                 reset with the others, and a checker
                                                                                 asserts that the copies are equal.
                                                                                 The path now has +913.4 ps.
``rst_n`` through ``work_ready`` of an egress port and the choice   -146.1       Fixed in ``355cbfa``. The work port
of the replicator's work port into its work register (on the RTL                 chooses its next item without
of ``05660e5``, after a change to the group-mark search)                         ``work_ready``, which now only enables
                                                                                 the work register.
``head_ptr_reg`` of one ingress through ``desc_valid`` and the      -125.5       Fixed in ``923ad5f``. ``desc_valid``
tracker's descriptor arbiter into ``s1_members_reg`` (on the RTL                 comes from per-entry pass flags
of ``355cbfa``)                                                                  through a one-hot head, off the binary
                                                                                 head pointer, whose fan-out to every
                                                                                 entry field took 860 ps. A checker
                                                                                 asserts that it equals the judgement
                                                                                 of the binary head.
``rst_n`` through ``s_axis_tready`` into the enable of the beat     -34.5        Fixed in ``4ab8492``. The beat
registers of each ingress, and through ``work_ready`` into the      -12.0        registers and the egress queues load
write enable of an egress job queue (on the RTL of ``923ad5f``)                  without ``rst_n`` in their enables,
                                                                                 and the reset valid flags qualify
                                                                                 them. ``s_axis_tready`` and
                                                                                 ``work_ready`` still fall in reset.
==================================================================  ===========  =========================================

6. Layout
=========

The reduced build (PORTS=2, LANES=32, SLOTS=8, MAX_MEMBERS=8) is laid out whole.
It has about 560,000 cells, well above the 40,000 cells up to which a block is laid out at its full size.
The parameters are already at the bottom of their ranges, and the 256 group contexts are fixed, so the reduced build is the smallest build of the whole block, and the layout is not split into units.
The netlist of ``make pnr``'s own synthesis replaces the flow's synthesis (``SYNTH_NETLIST_FILES``), and every later stage of OpenROAD-flow-scripts runs unchanged, up to the GDS merge.

The settings of ``syn/config.mk`` are listed in the following table.

===========================  ==============================  ============================================
Variable                     Value                           Reason
===========================  ==============================  ============================================
``CORNERS``                  WC BC                           Slow (SS, 0.63 V) and fast (FF, 0.77 V)
``WC_LIB_FILES``             SS cells and register files     Register files have a typical library only
``BC_LIB_FILES``             FF cells and register files
``DIE_AREA``                 500 x 500 um                    Core about a third full
``PLACE_DENSITY``            0.55
``MACRO_PLACE_HALO``         6 um by 1 um                    Room for the M4 pins on the tile sides
``MACRO_BLOCKAGE_HALO``      2 um                            Std cells close to the 308 small tiles
``RTLMP_FENCE_*``            15 um inside the core           Tile straps and pins clear of edge pins
``GDS_ALLOW_EMPTY``          ``fake.*``                      Tiles have no GDS
``HOLD_SLACK_MARGIN``        10 ps                           Hold repair margin over routed parasitics
``POST_FINAL_REPORT_TCL``    ``syn/report_corners.tcl``      Slack per corner, nets without wires
===========================  ==============================  ============================================

``make pnr`` fails on negative setup or hold slack at either corner, on router DRC violations, on signal nets without wires, and on a report or result that is missing or failed, and ``make synth`` fails on a unit or top run whose layout estimate misses the clock.

The results of ``make pnr`` with the RTL of the second tree, the voided partials, the reserved-opcode rule and the local aborts that yield to the parent's result are listed in the following table.
The run was on commit ``6e15431``, whose RTL is that of every later commit.

===========================================  ==================================================
Result                                       Value
===========================================  ==================================================
Synthesized cells, registers, tiles          559,058, 115,590, 340
Synthesized area                             126,049 um2
Setup slack by the synthesis estimate        +63 ps
Die area                                     500 x 500 um
Cells after layout                           720,488
Cell area after layout                       140,648 um2
Router DRC violations                        0
Signal nets without wires                    0 of 682,689
Setup WNS, TNS at WC                         +151.5 ps, 0
Hold WNS, TNS at WC                          +35.3 ps, 0
Setup WNS, TNS at BC                         +657.0 ps, 0
Hold WNS, TNS at BC                          +12.2 ps, 0
Equivalence of the routed netlist            Equivalent, tiles compared at their pins
Netlist test ``top_param_reduced``           Passed, 156 results, none wrong
Netlist reset from an unknown state          Passed
Synthesis time                               73 s
Layout time                                  628 s
Equivalence time                             191 s
===========================================  ==================================================

The run took 14 min 52 s with four threads, while simulations ran on the other cores of the 8-core machine, with a peak of 16.5 GB resident, as ``/usr/bin/time -v`` measured the whole target.
The worst setup path at WC runs from the ``m_axis_tready[0]`` input to an output data register of port 0's egress, and the hold repair's margin of 10 ps left +12.2 ps at BC after routing.
Against the first layout of the second tree (commit ``3f0ff1d``, die 500 x 500 um) the netlist grew by 2,417 cells and the cells after layout by 16,227, which were not sorted by kind.
That layout gave +89.6 ps of setup and +29.2 ps of hold slack at WC, +606.8 ps and +1.0 ps at BC, and took 1 h 8 min 30 s on a shared machine.
The first run of the second tree, on commit ``93913fb`` with the die of release 1.4 (470 x 470 um), stopped in global routing (GRT-0116).
About 1% of the die asked for more tracks than detailed routing can fill, up to 144% near the left edge beside port 0's packet-buffer tiles, where 3,253 nets had to cross an edge that offers 2,586 tracks, so the die was widened to 500 x 500 um and the tile fence moved with it.
Against release 1.4 the reduced netlist grew by 22,422 cells, 4,810 registers and 20 tiles.

The results of ``make pnr`` with the RTL of release 1.4, which adds reduce-scatter and all-gather groups to release 1.3, are listed in the following table.

===========================================  ==================================================
Result                                       Value
===========================================  ==================================================
Synthesized cells, registers, tiles          536,636, 110,780, 320
Synthesized area                             118,319 um2
Setup slack by the synthesis estimate        +46 ps
Die area                                     470 x 470 um
Cells after layout                           677,048
Cell area after layout                       131,133 um2
Router DRC violations                        0
Signal nets without wires                    0 of 642,925
Setup WNS, TNS at WC                         +66.7 ps, 0
Hold WNS, TNS at WC                          +34.8 ps, 0
Setup WNS, TNS at BC                         +650.7 ps, 0
Hold WNS, TNS at BC                          +4.9 ps, 0
Equivalence of the routed netlist            Equivalent, tiles compared at their pins
Netlist test ``top_param_reduced``           Passed, 156 results, none wrong
Netlist reset from an unknown state          Passed
Synthesis time                               337 s
Layout time                                  3,957 s
Equivalence time                             869 s
===========================================  ==================================================

The slacks come from ``syn/report_corners.tcl`` on the extracted parasitics of the routed design, and the other layout figures from the flow's own metrics and reports.
The figures are from one run of ``make pnr`` on an 8-core machine that the CI command, ``make test-long`` and other jobs shared, which took 1 h 26 min 4 s with a peak of 15.4 GB resident, as ``/usr/bin/time -v`` measured the whole target.
The worst setup path at WC runs inside a bank lane's fp32 adder, from ``s1_small_reg`` to ``s2_lzc_rest_reg``.
Against release 1.3 (commit ``8087eb3``) the reduced netlist grew by 3,166 cells and 459 registers, and the routed design's setup slack at WC fell from +178.3 ps to +66.7 ps, on a bank path whose logic did not change, so the difference is placement and not the new logic.
The release 1.3 run gave +21.5 ps of hold slack at WC and +5.3 ps at BC, the release 1.2 run +230.3 ps of setup slack at WC and +7.3 ps of hold slack at BC, and the release 1.1 run on ``d543297`` +301.3 ps and +8.2 ps.

7. Equivalence and netlist simulation
=====================================

The routed netlist (``6_final.v``, without fill and tap cells) is proved equal to the RTL of the reduced build.
The reference is the RTL as synthesis reads it, written as word-level cells, and the register files are compared at their pins.
The job runs in mode ``replace`` with registers free, the clock ``clk``, the synthesis stages as hints, and ``golden_x: dont_care``, because the reference holds one constant x where the RTL leaves a value open.

The synthesized netlist of the reduced build runs the top-level test ``top_param_reduced`` of ``dv/tb/top.list`` with its own generator, seed and arguments.
It is simulated with the ASAP7 cell models without timing and the register-file models of ``dv/models``, and without the bound checkers, whose modules a flat netlist no longer has.

The same netlist is started from an unknown state in ``dv/unit/gate_reset``.
Every input but the clock and the reset is unknown during 16 cycles of reset, and the inputs are idle afterwards.
From the second edge of the reset, ``s_axis_tready``, ``m_axis_tvalid``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid`` and ``irq`` must be low, and for 64 cycles after the reset they must be known.

The results are listed in the table of section 6.

8. Not run
==========

The following checks were not run.

* The default build is not laid out. Its timing is the synthesis estimate of each run, and the timing of section 5 for the paths between units.
* The paths between units of the default build are timed without the delay of the buffer trees that layout adds to heavy nets, and with the ports of each kind as port 0.
* The default build is not synthesized as one netlist, so it has no equivalence check and no netlist simulation.
* The merged GDS gets no KLayout DRC and no LVS. The router's own DRC is the layout check.
* No netlist is simulated with delays. The runs use the cell models without timing.
* The routed netlist is not simulated. It is proved equivalent to the RTL instead.
* Power and IR drop are not analysed (``PWR_NETS_VOLTAGES`` is not set).
* The register files are timed with their typical library at both corners, and their read of an address written in the same cycle is taken from the simulation models, not from the platform.
