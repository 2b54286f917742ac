==========================
Kayes-INR Mutation Testing
==========================

1. Method
=========

One-line faults are put into copies of the RTL, one per copy, to show that the tests fail when the design is wrong.
These are deliberate test bugs and never enter the product.
The table holds 180 of them from seven draws (row 89 left it, section 5.4).
The first draw gave 30 faults, half in control logic and half in the datapath.
The second draw gave 35 faults in the lines added since the first one, 20 in control logic and 15 in the datapath, which is every datapath line it could take that builds.
The third draw gave 16 faults in the lines of the reduction operators, 8 in control logic and 8 in the datapath of the bank lanes.
The fourth draw gave 32 faults in the lines of the contribution formats and the range flag, 16 in control logic and 16 in the datapath.
The fifth draw gave 28 faults in the lines of exact accumulation, 14 in control logic and 14 in the datapath.
The sixth draw gave 20 faults in the lines of reduce-scatter and all-gather, 16 in control logic and 4 in the datapath of the chunk owner.
The seventh draw gave 20 faults in the lines of the second tree, all in control logic, because every one of those lines lies in a control unit.
Each fault is run against one named test, and a fault is killed when that test fails.
A fault that cannot change the ports of its unit is proved equivalent to the unchanged design instead (section 3.1).

``scripts/mutants.py`` draws the lines, applies each fault to a copy and runs the named test through the test runner.
The table of faults is ``dv/mutants/mutants.tsv``, which was committed with empty results before any fault was run.

1.1 Units
---------

Every file in ``rtl/`` is a unit except ``kay_defs.vh``, the top-level wiring ``kay_inr.v`` and the RAM wrapper ``kay_ram_1r1w.v``.
Each file belongs to one kind and has one test that should catch a fault in it, as listed in the following table.
The test is the unit's own test where the unit has one, and a top-level test otherwise.

==========================================================  =================  ========  ==================
Files                                                       Unit               Kind      Test
==========================================================  =================  ========  ==================
``kay_ingress``                                             ingress judgement  control   ``ingress``
``kay_lookup_arb``                                          lookup arbiter     control   ``ingress``
``kay_rr_arb``                                              arbiter            control   ``primitives``
``kay_fifo``                                                FIFO               control   ``primitives``
``kay_chunk_tracker``, ``kay_tracker_*``                    tracker            control   ``tracker_default``
``kay_completion``, other ``kay_completion_*``              completion         control   ``tracker_default``
``kay_completion_tree``, ``kay_completion_link``            completion         control   ``completion_tree``
``kay_replicator``                                          replicator         control   ``egress_default``
``kay_work_port``                                           replicator         control   ``egress_workport``
``kay_work_marks``                                          replicator         control   ``egress_marks``
``kay_control``, ``kay_group_table``, ``kay_load_check``    control            control   ``control``
``kay_regs``                                                registers          control   ``control``
``kay_stats*``, ``kay_first_error``                         statistics         control   ``control``
``kay_bank_sched``, ``kay_lane``                            lane scheduling    control   ``bank_sched``
``kay_phase``                                               lane scheduling    control   ``top_one_group``
``kay_egress``, ``kay_egress_sender``                       egress sequencing  control   ``egress_default``
``kay_fp32_add``                                            adder              datapath  ``fp32_add``
``kay_upcast``, ``kay_upcast_elem``                         upcast             datapath  ``upcast``
``kay_downcast``, ``kay_downcast_elem``                     downcast           datapath  ``downcast``
``kay_sat_check``, ``kay_sat_check_elem``                   sat check          datapath  ``downcast``
``kay_secded_enc``, ``kay_secded_dec``                      SECDED             datapath  ``secded``
``kay_acc_bank``                                            bank forwarding    datapath  ``acc_bank``
``kay_exact_grid``                                          exact grid         datapath  ``exact_grid``
``kay_exact_add``                                           exact adder        datapath  ``exact_add``
``kay_exact_round``                                         exact conversion   datapath  ``exact_round``
``kay_pkt_buffer``                                          packet buffer      datapath  ``ingress``
``kay_egress_copy``, ``kay_result_xbar``                    result copy        datapath  ``egress_default``
``kay_rotator``                                             rotator            datapath  ``bank_sched``
``kay_owner``                                               chunk owner        datapath  ``owner``
==========================================================  =================  ========  ==================

A drawn row names the test of its unit from this table.
A row may later name a faster test of the same unit that also kills it (section 4.1).

1.2 Eligible lines
------------------

A line is eligible when it holds one whole statement of logic and at least one operator of section 2 applies to it.
Logic means a continuous or procedural assignment, a net declaration with an assignment, or an ``if`` condition, and a case label may stand in front of an assignment.
Comments, declarations without an assignment, parameters, ports, module headers, instance connections, ``for`` and ``case`` headers, ``begin`` and ``end`` lines and nets named ``unused`` are never eligible.
A statement that runs over several lines is not eligible either.
Conditions of generate blocks are left out too, because they choose the structure of a build rather than its behaviour.

1.3 Draw
--------

The draw reads the files of one commit, builds one list of eligible lines per kind (``rtl/FILE:LINE``, sorted), and shuffles each list once with GNU ``shuf``.
The random source of ``shuf`` is 1 MiB of SHA-256 output over the text ``SEED-KIND:N`` for N counting from 0, so the same seed, commit and ``shuf`` give the same order.
The first 15 lines of each order became rows 01 to 15 (control) and 16 to 30 (datapath).

The recorded draw is listed in the following table.

==================  ============================================
Item                Value
==================  ============================================
Commit              ``8849b1ab8c3648cc7b5a9315cfa4c76aa6c98d6f``
Seed                ``kay-mutants-1``
Eligible lines      1,777 control, 547 datapath
``shuf``            GNU coreutils 9.7
==================  ============================================

A row leaves the table only when its fault does not build or its line is gone from the RTL.
A later draw only adds rows (``scripts/mutants.py draw --add N --kind KIND``), taking the next lines of the kind's order that are not yet in the table, so that earlier rows keep their place.
All 30 drawn faults elaborated, so no row has left the table.

The recorded draw still counted statements over several lines, which the shortened script no longer takes.
At the drawn commit the script now finds 1,690 control and 523 datapath lines, so a later draw follows a different order from the recorded one, over the same commit and seed.

1.4 Draw of the added lines
---------------------------

The second draw covers the logic written after the first one: statistics, first-error capture, work queues, group marks and the tree paths of the tracker, completion, replicator and egress.
It takes only the eligible lines of the current files whose text is in no RTL file of the first draw's commit, and records its own commit, the first commit and its seed as a second ``# commit`` and ``# seed`` pair in the table heading.
Lines that were only renamed when a unit was split count as added, because their text changed.
Each kind is shuffled as in section 1.3, and every unit first takes its next lines in that order until it has two rows of the draw, after which rows are taken in order up to the count asked for.
The command was the following, once per kind (``--add 20``).

::

    scripts/mutants.py draw --since 8849b1a --seed kay-mutants-2 --kind control --per-unit 2 --add 20

The recorded draw is listed in the following table.

==================  ==============================================================
Item                Value
==================  ==============================================================
Commit              ``36d2f2877a4a49c53ecf5ded4b1d022bb309a6b8``
Lines added since   ``8849b1ab8c3648cc7b5a9315cfa4c76aa6c98d6f``
Seed                ``kay-mutants-2``
Eligible lines      1,124 control, 16 datapath
Rows                32 to 51 (control), 52 to 67 (datapath)
==================  ==============================================================

Ten units have added control lines (completion, statistics, replicator, egress sequencing, tracker, control, ingress judgement, registers, lane scheduling and the lookup arbiter), so the control rows are exactly two per unit.
Only the adder and the result copy have added datapath lines, and all 16 of them were drawn, so the two kinds could not be of equal size.

1.5 Draw of the operator lines
------------------------------

The third draw covers the lines written for the minimum and maximum operators, in the same way as section 1.4, with one change: lines are compared with their spacing collapsed, so a line that the formatter only realigned is not taken as added.
Without that rule most of the datapath lines offered were realigned register assignments of ``kay_acc_bank.v`` that carry no operator logic.
The command was the following, once per kind (``--add 8``).

::

    scripts/mutants.py draw --since 833daba --seed kay-mutants-3 --kind control --per-unit 1 --add 8

The recorded draw is listed in the following table.

==================  ==============================================================
Item                Value
==================  ==============================================================
Commit              ``889f9434c5dcaa082491381b220be0bde31b3a0e``
Lines added since   ``833daba926c5b5d1cc76c4be2b8bf4de69800b76``
Seed                ``kay-mutants-3``
Eligible lines      23 control, 12 datapath
Rows                68 to 75 (control), 76 to 83 (datapath)
==================  ==============================================================

The control rows fall in the lane, the ingress, the egress sender, the registers, the tracker and the group table.
The datapath rows fall in the operator path of the bank lanes, five in ``kay_fp32_add.v`` (the operator decode, the compare choice and the special-value registers that carry the result) and three in ``kay_acc_bank.v`` (the operator pipeline and the first-arrival select).

1.6 Draw of the format lines
----------------------------

The fourth draw covers the lines written for the bf16, fp16 and block-scaled fp8 contributions, the fp16 results and the range flag, in the same way as section 1.5.
The command was the following, once per kind.

::

    scripts/mutants.py draw --since c4a90af --seed kay-mutants-4 --kind control --per-unit 2 --add 16

The recorded draw is listed in the following table.

==================  ==============================================================
Item                Value
==================  ==============================================================
Commit              ``6e1861978e52724205fe648b91b5759a8104c78c``
Lines added since   ``c4a90af3b5e3cd0e317dca4235e868648304d5d9``
Seed                ``kay-mutants-4``
Eligible lines      102 control, 90 datapath
Rows                85 to 100 (control), 101 to 116 (datapath)
==================  ==============================================================

Eight units have added control lines, so the control rows are exactly two per unit.
They fall in the registers (the format fields and the group record), the completion unit (the range and ECC flags of a slot), the lane (the row part of a 16-bit or wide format), the ingress (the MX scale checks), the egress sequencing (the range flag and the fp16 shift), the statistics (the group record flags), the group table and load check (the output format) and the tracker (the output format choice).
Seven units have added datapath lines, and the two rows beyond two per unit went to the upcast.
The datapath rows fall in the upcast (four rows on the fp8 and 16-bit exponents and the MX scale), the downcast and sat check (two rows each on the fp16 constants and the 16-bit packing), the bank's range flags, the adder's range output, the result copy (the output format and the fp16 shift) and the packet buffer (its read data and side column).

1.7 Draw of the exact lines
---------------------------

The fifth draw covers the lines written for exact accumulation in slot pairs, in the same way as section 1.5.
The three exact arithmetic modules were added to the units of section 1.1 before the draw.
The command was the following, once per kind.

::

    scripts/mutants.py draw --since 26b9ea4 --seed kay-mutants-5 --kind control --per-unit 2 --add 14

The recorded draw is listed in the following table.

==================  ==============================================================
Item                Value
==================  ==============================================================
Commit              ``8eae555201e596e0afe8cea4009ead612848bc20``
Lines added since   ``26b9ea49137d927f3a440a772c1dfaed920c14a0``
Seed                ``kay-mutants-5``
Eligible lines      99 control, 160 datapath
Rows                117 to 130 (control), 131 to 144 (datapath)
==================  ==============================================================

Six units have added control lines, and three of them have only one: the load check (the exact refusal), the registers (the CFG2 write of the exact bit) and the egress sequencing (the output-format field of the header).
Each of those got its one row, the ingress and the lane two each, and the tracker, which holds 91 of the 99 lines, the other seven (pair candidates, the two-slot quota and the pair free).
The completion unit's one changed line, the drain time, is a parameter, which is never eligible (section 1.2).
The datapath rows fall in the bank (five rows on the half reads and writes, the exact operand select and the conversion delay), the grid converter (four), the conversion stages (three) and the exact adder (two).

1.8 Draw of the collective lines
--------------------------------

The sixth draw covers the lines written for the reduce-scatter and all-gather collectives, in the same way as section 1.5.
The chunk owner was added to the units of section 1.1 before the draw.
The command for the control rows was the following, and the datapath rows were drawn with ``--add 4``.

::

    scripts/mutants.py draw --since 3d23112 --seed kay-mutants-6 --kind control --per-unit 2 --add 16

The recorded draw is listed in the following table.

==================  ==============================================================
Item                Value
==================  ==============================================================
Commit              ``5bf067bffea0d404eec77f099bb08ddf0a7d2a08``
Lines added since   ``3d23112b496ff4bf509bd8065b4a805ffde0901d``
Seed                ``kay-mutants-6``
Eligible lines      83 control, 31 datapath
Rows                145 to 160 (control), 161 to 164 (datapath)
==================  ==============================================================

Eight units have added control lines, and the lane has only one, which got its row.
The control unit (the group table and the load check) got the one row left after two per unit, and the ingress, the egress sequencing, the registers, the tracker, the replicator and the completion unit two each.
The rows fall on the collective field of the registers, the context and the headers, the owner in the completion records and the replicator, the rank rule of LOAD and the fault descriptors of the ingress, the tracker and the lane.
All 31 datapath lines are in the chunk owner, so its four rows fall there.

1.9 Draw of the second-tree lines
---------------------------------

The seventh draw covers the lines written for the second tree, in the same way as section 1.5.
Every added line lies in a control unit, so the draw offered no datapath line and every row is a control row.
The two new files were given to their units before the draw (``kay_tracker_links.v`` to the tracker and ``kay_completion_link.v`` to the completion unit, with the test of ``kay_completion_tree``).
The command was the following.

::

    scripts/mutants.py draw --since 8788413 --seed kay-mutants-7 --kind control --per-unit 2 --add 20

The recorded draw is listed in the following table.

==================  ==============================================================
Item                Value
==================  ==============================================================
Commit              ``2c5107da92bff4d8e329ca85bfaef8dd3cc34fc8``
Lines added since   ``8788413d59f005d00f95d590bc7f685357c7704f``
Seed                ``kay-mutants-7``
Eligible lines      402 control, 0 datapath
Rows                165 to 184 (control)
==================  ==============================================================

Eight units have added control lines, and each got two rows before the four rows left over went in order to the control unit and the completion unit.
The completion unit holds 179 of the 402 lines, 90 of them in ``kay_completion_link.v``, and the control unit 81.
The rows of each unit are listed in the following table.

===================  ================  ==============================================================
Unit                 Rows              Lines
===================  ================  ==============================================================
Control              165, 166, 169,    The retry refusal of a second parent port, the reset of the
                     172               LINK flops and the second parent port fields read from the
                                       context
Completion           167, 170, 171,    The reset of the link generations, the second-tree flag of an
                     174               allocation, and the hold-off of the latest change and the reset
                                       of its valid bit
Tracker              173, 176          The port bits cleared by LOAD, and the other parent port of an
                                       acknowledgement sent again
Ingress judgement    175, 182          The arrival on a second port, and the parent port of the
                                       descriptor
Replicator           177, 180          The move of an item, and the ALT_PORTS field of the mask copy
Egress sequencing    178, 179          The turn of the acknowledgement copies, and the chunk of a reply
Registers            181, 183          The ALT_PORTS write, and the uplink field of a LINK command
Statistics           168, 184          The reset of the toggle event and its group
===================  ================  ==============================================================

The three rows in ``kay_completion_link.v`` (167, 171 and 174) name ``completion_tree``, and the other completion rows ``tracker_default``.

The first run of the draw (``scripts/mutants.py run --ids 165-184 --record``) killed 16 rows, and four survived their named tests.
Their handling is listed in the following table.

=====  ==========================================  ===================================================================
Row    Fault                                       Outcome
=====  ==========================================  ===================================================================
170    The second-tree flag of an allocation       ``tracker_default`` builds no group with a second parent port, so
       inverted                                    the row's test was changed to ``completion_tree``, which kills it
171    The hold-off of the decision just after a   No completion test put two decisions of one group back to back in
       change of the same group inverted           the uplink lane, so ``completion_link`` was written, a testbench of
                                                   ``kay_completion_link`` alone, and kills it
166    Reset value of the LINK flops inverted      Waived: a group's flop is read only for a LINK to a group that is
                                                   not free, and the LOAD that made it so wrote the flop
174    Reset value of the lane's last-change       Waived: the register is written at the first edge after reset, two
       valid bit inverted                          edges before the first decision can reach the stage that reads it
=====  ==========================================  ===================================================================

Rows 166 and 174 are the two waivers that the requirements allow, each a reset value that no port can see.
The formatter re-spaced the line of row 73 (``assign dec_reduce`` in ``kay_chunk_tracker.v``) when the block around it gained longer names, so the runner no longer found its text and reported the line as gone.
The row's old and new text and its line number were brought to the re-spaced line, which is the same statement, and the row is killed by its test as before.
With them the table holds 177 killed rows, 1 proved equivalent and 2 waived.

2. Operators
============

Each row gets one operator from the fixed list in the following table.
Row N tries the operators in list order starting at entry (N - 1) mod 12, wrapping round, and takes the first one that applies to its line.
The operator changes the leftmost place on the line where it applies.

===  ====================  =====================================================  =================================
#    Operator              Change                                                 Example
===  ====================  =====================================================  =================================
0    ``invert-condition``  Negate the condition of an ``if``                      ``if (x)`` to ``if (!(x))``
1    ``eq-to-ne``          Swap ``==`` and ``!=``                                 ``a == b`` to ``a != b``
2    ``lt-to-le``          Swap ``<`` and ``<=``, or ``>`` and ``>=``             ``a < b`` to ``a <= b``
3    ``and-to-or``         Swap ``&&`` and ``||``                                 ``a && b`` to ``a || b``
4    ``add-to-sub``        Swap binary ``+`` and ``-`` outside an index           ``a - b`` to ``a + b``
5    ``constant-bit``      Flip bit 0 of a sized constant                         ``1'b0`` to ``1'b1``
6    ``drop-or-term``      Drop one term of an ``|`` or ``||`` chain              ``a | b | c`` to ``a | c``
7    ``reset-value``       Replace a register's next value by its reset value     ``q_reg <= d`` to ``q_reg <= 0``
8    ``off-by-one``        Add one to a constant, or one off a constant index     ``x[3]`` to ``x[2]``
9    ``stuck-select``      Hold the condition of a ``?:`` select at zero          ``s ? a : b`` to ``1'b0 ? a : b``
10   ``drop-not``          Remove a unary ``!`` or ``~``                          ``!x`` to ``x``
11   ``invert-value``      Invert the whole value of a one-line assignment        ``y = e`` to ``y = ~(e)``
===  ====================  =====================================================  =================================

Replication counts are never changed, because a wider zero fill gives the same value.

3. Running
==========

``make mutants`` runs every row with ``scripts/mutants.py run`` and fails unless every row is killed, proved equivalent or waived.
``MUTANTS=01,04`` runs only the listed rows, and ``MUTANT_JOBS`` sets the number of parallel runs (the make job count by default).
Everything is written under ``build/mutants``.

A run first copies ``rtl/`` to a snapshot, so that a commit landing during the run cannot mix two versions of the design.
Each row then gets its own copy in ``build/mutants/ID/rtl``, where the row's old text is replaced by its new text.
Because the RTL changes after the draw, the old text is found by an exact match of the whole line without indentation, at the matching line nearest the recorded line number, anywhere in the file.
A row whose old text is in no line of its file is reported as ``line gone`` and fails the run, until the row is removed from the table by hand and the reason is written in section 5.
The copy must elaborate in slang with the mutated module on top, or the row is reported as ``no build``.
The named test then runs through ``scripts/run_tests.py`` with ``--rtl``, which rewrites the test's file lists into the test folder with ``rtl/`` pointing at the copy, and ``--test-dir``, which keeps the test folders under ``build/mutants``.

Every named test also runs once on the unchanged snapshot.
A row counts as killed only when that baseline passes and the runner reports a failed check for the mutant, which is a ``TEST FAILED`` line, an error line of a check or assertion, or a testbench watchdog.
A wall-clock time-out, a log without a verdict and a design that does not elaborate are not kills.

A mutant run ends at its first error, because that error already decides the kill.
The runner's ``--stop-on-error`` adds the simulator's stop after one error (``SIM_STOP_ON_ERROR`` in ``tools/tools.mk``), which ends the run at the first error of a checker or of a testbench that reports with ``$error``, and the plusarg ``+stop_on_error``, with which the testbenches that report with ``$display`` print ``TEST FAILED: first error`` and finish at their first failed check.
The baselines and ``make test`` run without either, so a passing test runs its whole stimulus as before and a failing one still reports every error.
A baseline that passes is recorded for ``make test`` of the same make call, which takes it instead of running the test again when every input is the same (section 4.1 of the verification plan).
The results of a run are written to ``build/mutants/results.tsv``, and ``--record`` also writes them into the table's ``result`` column.

``scripts/mutants.py run --test NAME`` runs rows against another test without touching the table, which is how the tests for the survivors of section 5 were found.

3.1 Equivalence proofs
----------------------

A row listed in ``dv/mutants/equivalence/proofs.tsv`` is proved with eqy (Yosys) instead of being run against its test.
The flow's equivalence check takes only a netlist as the design under check (``tools/README.rst``), so it cannot compare two RTL versions.
Only a row whose fault cannot change the ports of its unit belongs there, with the reason given in section 5.1.
Each line of the list names the row, an eqy job of the same folder and the parameter values of the run, which replace the job's own ``-G`` settings.
The gold design is the run's snapshot of ``rtl/`` and the gate design is the row's mutated copy, in ``build/mutants/ID/gold`` and ``build/mutants/ID/gate``, where the job copy and its log are also written.

The row is reported as ``equivalent`` only when eqy passes on every line of the row.
A failed partition is reported as ``not equivalent``, and an unknown partition or an eqy error as ``undecided``, and both fail the run.
The summary counts proved rows as ``equivalent``, apart from the killed ones.
``EQY`` sets the eqy command (``eqy`` by default).

4. Table
========

``dv/mutants/mutants.tsv`` holds one row per fault, with the columns listed in the following table.
When a unit is split, a row whose line moved names the file that now holds the same line, and its line number stays that of the drawn commit.
Row 01 names ``kay_completion_local.v`` for this reason, because its line left ``kay_completion.v`` when the completion unit was split.

============  ================================================================
Column        Content
============  ================================================================
``id``        Row number, two digits
``file``      RTL file
``line``      Line number at the drawn commit
``unit``      Unit of section 1.1
``kind``      ``control`` or ``datapath``
``operator``  Operator of section 2
``old``       Line text at the drawn commit, without indentation
``new``       Line text with the fault
``test``      Test that catches the fault
``result``    Result of the last recorded run
``waiver``    Reason, for a waived row only
============  ================================================================

4.1 Faster tests
----------------

A killed fault often costs as much as a passing run of its test, or more.
A fault that stalls the design is caught only by a stall check or a watchdog after many cycles (row 58 fails ``egress_default`` at cycle 200,024), and before runs ended at their first error (section 3) most testbenches also ran a killed row to the end of its stimulus.
A row whose test is long may therefore name a shorter test of the same unit, usually a smaller build of the same testbench, where the same cycles run several times faster.
The shorter test must pass on the unchanged design and must kill the row when run with ``scripts/mutants.py run -j 1 --ids ID --test NAME``.
A build error or a wall-clock time-out is not a kill, while a failure at the testbench's own cycle watchdog is one.
A row keeps its drawn test when no shorter test kills it, and a proved row keeps its entry in ``proofs.tsv``.
Only the ``test`` column changes, so the rest of the row still matches the draw.

The rows that name a test other than the one of section 1.1 are listed in the following table.
The adder, upcast, downcast, SECDED, exact and primitives rows keep their tests, because each of those testbenches has one build only.
Row 01 keeps ``completion_drain``, which takes about 3 s.

====================  ===========================  ==========================================================
Drawn test            Test now                     Rows
====================  ===========================  ==========================================================
``tracker_default``   ``tracker_abort_meets``      07, 11, 15, 33, 35, 39, 73, 86, 88, 100, 120, 123
``tracker_default``   ``completion_random_start``  10, 13, 31, 38, 99, 117, 118, 119, 121, 122
``egress_default``    ``egress_reduced``           12, 18, 25, 29, 40, 41, 43, 52, 58, 62, 65, 66, 67, 70, 84,
                                                   90, 96, 109, 112, 127
``control``           ``control_small``            03, 06, 34, 36, 37, 45, 46, 47, 72, 74, 75, 85, 91, 92, 95,
                                                   97, 98, 126, 129
``acc_bank``          ``acc_bank_small``           23, 28, 77, 79, 82, 103, 106, 134, 136, 139, 140, 142
``ingress``           ``ingress_small``            02, 05, 09, 14, 42, 44, 69, 71, 89, 93, 110, 113, 124, 125
``bank_sched``        ``bank_sched_ports2``        48, 49, 68, 87, 94, 128, 130
``tree_pair``         ``tree_parent_busy``         50, 51
====================  ===========================  ==========================================================

Each of these unit tests runs its testbench at 32 lanes, and at 2 ports and 8 slots where the testbench has those parameters.
``tree_parent_busy`` is a tree test with one engine instead of the three of ``tree_pair``.
Twelve tracker rows fail ``tracker_abort_meets``, most of them within a second, and the other ten survive it.
Those ten fail ``completion_random_start`` and ``tracker_reduced`` alike, in 64 s and 76 s summed over the rows.
``tracker_reduced`` and ``tracker_ports8_small`` kill all 22 tracker rows, in 154 s and 196 s.
Rows 50 and 51 fail ``tree_parent_busy`` (21 s, baseline 6 s), ``tree_ecc_partial`` (28 s, baseline 5 s) and ``tree_result_unheld`` (20 s, baseline 9 s), while ``tree_flat_root`` kills row 50 only.
These trials ran ``scripts/mutants.py run -j 2 --ids ROWS --test NAME`` on cores 2 and 3 on commit ``1fdad36``, and the times are the row seconds that the script printed.

5. Results
==========

The rows of the fifth draw were first run on their own with ``scripts/mutants.py run --ids 117,...,144 --record`` on commit ``2722387``, and all 28 were killed.
The results of the whole table were then measured by ``make mutants`` on commit ``f2312be``, eight rows at a time, and the 141 rows took 241 s by the script's own count.
The 20 rows of the sixth draw are recorded in the table as killed by their drawn tests, and the 20 rows of the seventh draw as their runs of section 1.9 left them.
The results of every draw are listed in the following table.

===========  =====  ======  =====  ======  =====  =====  =======  =====
Result       First  Second  Third  Fourth  Fifth  Sixth  Seventh  Rows
===========  =====  ======  =====  ======  =====  =====  =======  =====
Killed       30     35      16     30      28     20     18       177
Equivalent   0      0       0      1       0      0      0        1
Survived     0      0       0      0       0      0      0        0
Waived       0      0       0      0       0      0      2        2
===========  =====  ======  =====  ======  =====  =====  =======  =====

The first draw counts row 84, drawn in place of row 32 (section 5.4).
The 81 rows of the first three draws were measured before by the ``make mutants`` step of the CI command on a clean clone of commit ``69277ac``, eight rows at a time, in 140 s (486 s on two cores on commit ``d543297``, with the same results).
Release 1.0 ran the first 65 rows with ``make mutants JOBS=2`` on commit ``d7eb100`` in 1,330 s, and all were killed.
Before this run the first 30 rows were run on their own after the completion unit was split (``make mutants JOBS=2`` on commit ``36d2f28``), and all 30 were killed.

5.1 Survivors
-------------

Seven rows were not killed by their first test, and the action taken for each is listed in the following table.

===  =====================  =======================================================  ===========================
Id   First test             Finding                                                  Test now
===  =====================  =======================================================  ===========================
01   ``tracker_default``    Survived                                                 ``completion_drain``
04   ``egress_default``     Wall-clock time-out                                      Row left (5.4)
13   ``tracker_default``    Survived after the tracker's tree-mode changes           ``completion_random_start``
                                                                                     (new directed case)
50   ``ingress``            Survived                                                 ``tree_parent_busy``
51   ``ingress``            Survived                                                 ``tree_parent_busy``
101  ``downcast``           Survived, no effect at the ports of ``kay_downcast``     Proof ``row101.eqy``
106  ``acc_bank``           Survived                                                 ``acc_bank_small``
                                                                                     (new directed case)
===  =====================  =======================================================  ===========================

Row 01 starts the per-slot retirement sum at all ones, so the lane count of every slot drifts by 15 each cycle (by 3 with two ports).
The count then passes zero only once every 128 cycles, which delays the abort of a slot by about 1,500 cycles but never lets it leave early.
No test bounded the time from an abort to its replication, so every test of ``tracker.list`` and the top-level tests ``top_one_group``, ``top_timeout_abort``, ``top_faults_random``, ``top_teardown`` and ``top_short_packets`` passed with it.
The new test ``completion_drain`` (``dv/unit/tracker/tb_completion_drain.sv``, list ``dv/unit/tracker/completion.list``) drives the completion unit alone through 400 aborts with and without packets in the lanes, with retirements on several lanes in one cycle, and requires each abort to be replicated between 12 and 20 cycles after the later of the abort and the last retirement.
The unchanged design replicates every abort after 16 cycles, and row 01 fails the test at its first abort.

Row 04 inverted the grant test of the replicator's slot-free fields.
``egress_default`` reported the fault at cycle 52 (a free of a slot not in use) but kept running, because its error lines carry no ``error:`` prefix that the runner recognizes and its watchdog is 20,000,000 cycles, so the run reached the 600 s limit.
``top_one_group`` failed with it in under three minutes.

Row 13 makes the tracker's abort wait for waiting descriptors of the other chunks of its group instead of its own chunk.
After the tracker took no request during reset and gained its tree-mode rows, ``tracker_default`` and ``top_timeout_race`` no longer met that case, and the row survived both.
A directed case of ``tb_tracker.sv`` now raises an abort while the last member of the same chunk waits behind other ports' descriptors, and while a descriptor of another chunk of the group waits, and checks the order of section 5.6 of the interface specification; the row fails it in both rounds.

Rows 50 and 51 of the second draw hold the lookup arbiter's down flag (``lk_down``) at one or at zero.
Their first test, ``ingress``, holds no group table, so both survived it.
With row 50 every lookup goes through the map of parent groups, where a member's group is not found.
With row 51 a result from the root is looked up under the root's group number (7), which no leaf has loaded.
In ``tree_pair`` both faults leave chunk 0 of each leaf unfinished, and the test fails with ``chunk 0 never ended``, so both rows named ``tree_pair`` before they moved to ``tree_parent_busy`` (section 4.1).

Row 101 sets bit 16 of a lane value for bf16 and fp16 results in ``kay_downcast_elem.v``.
``kay_downcast`` packs only bits 15:0 of each lane for these formats, and one stage register (``s1_fmt_reg``) chooses both the lane value and the packing, so the upper half of a 16-bit lane value never reaches a port.
No test can kill the row, so ``dv/mutants/equivalence/row101.eqy`` proves ``kay_downcast`` with the fault equal to the unchanged unit (section 3.1).
The job compares the ports, the registers and the result of each lane before packing (``result_sign`` and ``result_mag``), and leaves the lane values unmatched, because their upper halves differ.
The list runs it at 4 lanes, where every packing already puts several lanes into one 32-bit word and leaves the upper words zero as at 128 lanes, and it passed in 5 s in the run above.
The same job at the default 128 lanes passed in 448 s with a peak of 1.5 GB, run once through the script on the files of commit ``25a879f`` with ``LANES=128`` in the list, which is too long for every run.

Row 106 resets every range flag of the bank to one.
In the engine every slot is allocated before its ops and the allocation clears the slot's flags, so no top-level test can see the reset value.
Reset is specified to clear the flags as an allocation does (microarchitecture document, section 8.2), and the bank's checker accepts ops of a slot that was never allocated, so the unit test may use rows straight out of reset.
A directed case of ``tb_acc_bank.sv`` now sends one or two plain ops with ``op_range`` clear to every row of the last slot from the first cycle after reset, before any allocation, and expects ``row_range`` to stay low.
The unchanged design passes the six ``acc_bank`` tests and the two ``props_acc_bank`` runs with it, and row 106 fails ``acc_bank`` at the first row event (``row of job 0 range 1, expected 0``, also reported by ``a_row_range`` of the checker).

5.2 Rows measured again
-----------------------

Rows 23 and 28 (``kay_acc_bank``) are named to ``acc_bank``, which did not compile at the first run.
Its error injection wrote ``dut.u_acc_ram.mem``, while the RAM wrapper now holds that array inside the generate block ``g_flops``.
After the path was corrected, ``acc_bank`` passes on the unchanged RTL and fails with both faults (``poison_valid 1, expected 0`` for row 23, ``ecc_corr 1, expected 0`` for row 28).

5.3 Waivers
-----------

No row is waived.

5.4 Rows that left and rows added
---------------------------------

Row 04 left the table because its line (``if (free_grant[slot]) begin`` in ``kay_replicator.v``) is gone: slot frees moved from the replicator to the completion unit.
Row 31 was drawn in its place with ``scripts/mutants.py draw --add 1 --kind control`` from the same commit, seed and order, after the draw was changed to pass over lines whose text is gone from the working tree (the first line it offered, in ``kay_regs.v``, was gone too).
It removes one term of the tracker's free-slot choice in ``kay_tracker_slots.v`` and fails ``tracker_default`` on the checker's slot count.
The files added since the drawn commit are mapped to their units in the script, so that later draws can reach them, but the order of the first 30 rows is that of the drawn commit.

Rows 32 to 67 were added by the draw of section 1.4 and committed with empty results before any of them ran.
Rows 68 to 83 were added by the draw of section 1.5 and committed with empty results before any of them ran, and all 16 were killed by their first tests (``scripts/mutants.py run --ids 68,...,83 --record`` on commit ``55a8bf2``).
Rows 85 to 116 were added by the draw of section 1.6 and committed with empty results before any of them ran.
Their first run, recorded in the table at commit ``2dd279b``, killed 30 of them, and rows 101 and 106 survived (section 5.1).
After the proof of row 101 and the new case for row 106, ``scripts/mutants.py run --ids 85,...,116 --record`` on commit ``515a3b4`` killed 31 of them and proved row 101 equivalent.

Row 32 left the table because its line (``work_children_reg <= {MM{1'b0}};`` in ``kay_work_port.v``) is gone: the work register now loads one precomputed next item, so that ``work_ready`` from the egress only enables it, which fixed a path between units that missed the clock.
Row 84 was drawn in its place with ``scripts/mutants.py draw --add 1 --kind control`` from the first draw's commit, seed and order.
It inverts the byte count of a packet's last beat in ``kay_egress_sender.v`` and fails ``egress_default``.
Row 63 left the table because it does not build: the operator moved an index to bit 0 of ``lzc_in4``, which is declared ``[3:1]`` in ``kay_fp32_add.v``, and slang refuses the reference.
No other datapath line was left to draw in its place.

Row 89 left the table because its line (``wire scale_keep_bad = !header_only && |(scale_used & ~scale_keep);`` in ``kay_ingress.v``) is gone: a reserved opcode is judged for keep on its 16 header bytes alone, so the scale bytes are now checked for contributions and results only.
No row was drawn in its place, and the fourth draw keeps 31 rows.

Rows 145 to 164 were added by the draw of section 1.8 and committed with empty results before any of them ran, and their results were recorded on commit ``7a04512``.
Rows 165 to 184 were added by the draw of section 1.9 on commit ``93913fb`` and committed with empty results before any of them ran.

5.5 Run time
------------

The whole table was run on two cores with ``taskset -c 2,3 /usr/bin/time -v python3 scripts/mutants.py run -j 2``, each time from an empty ``build/mutants``, before and after the rows moved to the tests of section 4.1.
The times are listed in the following table, where processor time is the user and system time of the command and its children.
Every run killed 140 rows and proved row 101 equivalent.
Run 2 of the drawn tests took the table of ``1fdad36`` into a checkout of ``21312a4``, whose RTL and tests are the same.

=====================  ===========  =========  ==============  ===========
Table                  Commit       Wall time  Processor time  Peak memory
=====================  ===========  =========  ==============  ===========
Drawn tests, run 1     ``1fdad36``  1,122 s    1,559 s         2.5 GB
Drawn tests, run 2     ``1fdad36``  1,241 s    1,868 s         2.5 GB
Faster tests, run 1    ``21312a4``  380 s      628 s           2.5 GB
Faster tests, run 2    ``21312a4``  332 s      629 s           2.5 GB
First error            ``1b607d1``  88 s       168 s           0.5 GB
=====================  ===========  =========  ==============  ===========

The processor time fell by 60 % to 66 % and the wall time by 66 % to 73 % with the faster tests.
Ending each mutant run at its first error (section 3), measured with the same command on commit ``1b607d1``, took it to 168 s, about a tenth of the drawn tests' figure.
In run 1 of the drawn tests the 22 tracker rows took 910 s of the 2,099 s that the script counted over all rows, and the 20 egress rows took 457 s.
In run 1 of the faster tests the same rows took 97 s and 61 s.
Other work shared the machine during every run, so the wall times vary.
The two runs of the faster tests differed by 48 s of wall time but by less than 1 s of processor time, while the two runs of the drawn tests differed by 309 s of processor time.
A row of an unchanged test such as ``exact_grid`` took about 11 s in run 1 of the drawn tests and 20 s to 26 s in run 1 of the faster tests.
Row 14 sets the peak memory, and it reached 2.5 GB against every ingress test tried.
