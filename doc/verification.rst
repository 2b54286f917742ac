=====================================
Kayes-INR Top-Level Verification Plan
=====================================

1. Environment
==============

The top-level testbench drives ``kay_inr`` through its ports alone, with models of the devices around it, and checks every packet that leaves the engine against a transaction-level model and against expected values from a NumPy generator.
It was written from the interface specification without reference to the RTL bodies, and every expected value comes from the model or the generator.

The testbench module ``tb`` takes the build parameters PORTS, LANES, SLOTS and MAX_MEMBERS and passes them to the design.
Each stream port is connected through an interface at the widest build (1,024 data bits), so the classes do not depend on the parameters.
The design starts from a random state and runs with its bound checkers and the testbench assertions enabled.

The parts of the environment are listed in the following table.

==========================  =================================  ===========================================================
Part                        Files                              Role
==========================  =================================  ===========================================================
Testbench top               ``dv/tb/tb.sv``                    Clock, cycle count, design instance, port mapping
Port assertions             ``dv/tb/kay_tb_protocol.sv``       Outputs low in reset, stalled beats and responses stable
Member endpoints            ``dv/tb/kay_tb_member.svh``        One per member, with skew, retries and resends
Ingress drivers             ``dv/tb/kay_tb_ingress.svh``       One per port, with gaps, faults and lost tlast
Switch-core model           ``dv/tb/kay_tb_egress.svh``        One per egress port, open, random, in holds or held
Host model                  ``dv/tb/kay_tb_host.svh``          AXI4-Lite accesses, LOAD, READ, TEARDOWN, counters
Parent engine               ``dv/tree/kay_tree_nodes.svh``     ``tree_parent``, in the tree testbench (section 9)
Scenario                    ``dv/tb/kay_tb_scenario.svh``      Groups, payload pool and expected results from files
Scoreboard                  ``dv/tb/kay_tb_scoreboard.svh``    Headers, payloads, flags, latency, completions
Environment                 ``dv/tb/kay_tb_env.svh``           Start, reset, traffic plans, watchdogs, end checks
Tests and cover points      ``dv/tb/kay_tb_tests.svh``         One class per directed test, traffic test by plusargs
Reference model             ``dv/model/kay_model_pkg.sv``      Groups, chunks, slots, NACKs and counters
Numeric generator           ``dv/gen/kay_gen.py``              Scenarios, member payloads, expected results
==========================  =================================  ===========================================================

1.1 Members and ports
---------------------

Every member of every group has its own endpoint object, attached to the ingress driver of its port.
A member queues the first send of each chunk at its start cycle (its skew) and may be limited to a number of open chunks.
It sends a chunk again after a busy NACK (after 40 to 300 cycles) and after an abort NACK (after 2 to 40 cycles), and gives a chunk up after a draining NACK.
After a busy NACK with the all-chunks flag it sends again every chunk of the group that it has sent and holds no result for.
NACKs for chunks it has not sent or already holds a result for are ignored.
Because a dropped packet gets no answer, a member in a test with corrupted packets or count faults also sends a chunk again when nothing has come back for twice the group's timeout plus 2,000 cycles.
Every attempt of a chunk carries the same data.
Every contribution carries its group's operator in the reduce field, and the exact flag in bit 74 for an exact group.
The scoreboard checks bits 74:72 of every packet the engine sends against the loaded operator and exact flag, and bits 77:75 against the loaded output format in a result and zero in a NACK or status packet.

The ingress driver of a port serves its members' queued sends in order, back to back unless gaps are asked for, and can add a faulty copy after a good packet or corrupt a good packet of a faulty group.
Header beats carry random bits above bit 127, some of them with only tkeep bits 15:0 set, and the last payload beat carries random bytes above its tkeep, all of which ingress must accept.
A reset cuts the packet on the wires, and a send queued during reset is presented so that it is taken in the first cycle after reset.

The faults and the counter each must reach are listed in the following table.

==========  ========================================================================  =================
Fault       Packet                                                                    Counter
==========  ========================================================================  =================
errored     tuser on one beat                                                         errored
length      One payload beat too many or too few, count 0, or count above 16 x LANES  length
lost tlast  tlast missing, so the next packet is merged into it                       length
keep        A header keep bit clear, a payload keep bit clear, or a wrong tail        keep
protocol    Opcode 1 to 15                                                            protocol
unknown     A group that is never loaded                                              unknown
rank        Rank at or above MAX_MEMBERS, outside the bitmap, or on another port      rank
format      The other fp8 format                                                      format
operator    Another reduce code than the group's (0 to 3), with another entry's data     format
duplicate   A second copy while the slot accepts, or after it is full                 duplicate or late
late        A copy after the member's result, or half the chunk space behind          late
count       A count that differs from the slot's, with the same beat count            length
==========  ========================================================================  =================

1.2 Host and switch core
------------------------

The host model writes the staging registers, CFG2 included, writes a command and polls CMD_STATUS until busy clears, then checks refused and done.
A CFG2 write must answer OKAY.
With ``+CFG2_ABSENT`` the host also takes SLVERR on a CFG2 write of 0, which lets sum groups run against an engine of release 1.0; no list uses it.
It tells the model of a teardown at the command write, since draining NACKs can leave before the status is read back.
The switch-core model of each egress port keeps tready open, random (60% ready), in long holds (100 to 1,500 cycles held, 50 to 600 open) or held until released.

1.3 Watchdogs
-------------

A test fails when it runs past its cycle limit (400,000 by default), when no beat moves on any port for 20,000 cycles while a member still waits, when a register access is not answered in 2,000 cycles, or when its members have not finished within the test's own limit.

2. Reference model
==================

The model is told of every packet the ingress drivers complete, of every load, teardown and free the host sees, of resets and counter clears, and of every packet that leaves the engine.
It judges each packet with the ingress checks in the specified order, and a contribution whose reduce field (bits 74:72, with the exact flag in bit 2) differs from its group's operator and exact flag is judged as format.
A packet that passes goes to the tracker, whose outcome the model does not predict, because the order of decisions across ports and the cycle of each free are not visible.
Instead the model checks each answer for legality when it appears and checks the totals at the end.

The model's checks are listed in the following table.

=============================  ===============================================================================
Event                          Check
=============================  ===============================================================================
Any packet sent                Reduce field equal to the group's operator, bits 127:74 zero
Result                         Sent to a member of the group on its own port, once per member and chunk, in ascending rank order per port for one chunk
All-chunks busy NACK           Carries chunk 0 and goes to a member of the group on its own port
Busy NACK                      Answers the oldest open copy of its port in arrival order, and the group was at quota, the engine out of slots or the chunk beyond the window (by the model's upper bound on held slots and lower bound on the base); an exact chunk counts two slots, and its miss may also be refused while at least SLOTS/2 chunks may be held
Draining NACK                  Answers an open copy in arrival order, after the teardown was written
Abort NACK                     Sent to a member on its own port, no earlier than the timeout after the attempt's first copy
Chunk at the end               A chunk with one result has all of them, every member sent a copy that was not refused before the first result, every member got the same number of abort NACKs
Counters 0 to 11               Add up to the packets sent on the port
Ingress counters 1 to 7        Equal the packets the model judged there, within the packets whose group was changing state
Counters 10 and 11             At least the busy and draining NACKs seen, and more only on a port that also sent an all-chunks busy NACK
Counters 12 to 15              Equal the abort, result and NACK packets seen (all-chunks NACKs included), and the results with ecc_error
Accepted                       At least the completed members of the port, at most that plus its abort NACKs and open chunks
Duplicate and late             Zero in tests that never repeat a packet
=============================  ===============================================================================

A group whose status changed near a packet (a load, a teardown or a free within 3,000 cycles after its last beat, 4,000 in the teardown test) may see either status, and its packets may land in the unknown counter.
A chunk whose last result left at least 64 cycles earlier is taken as freed.

The busy check of an exact miss is loose, because a free pair is sure to exist only while fewer chunks than pairs are held.
Tests that let each decision and each free settle before the next use the model's slot-pair ledger instead, which applies the allocation rules of interface section 5.5 and predicts every busy refusal exactly.
It knows a pair by the chunks it holds rather than by its slot numbers, because the tracker may take any of several free pairs.
An ordinary chunk that could join more than one half-used pair makes the ledger's later free pairs depend on the tracker's choice, so the ledger marks the choice, and the tests arrange their steps so that every prediction they compare holds for any choice.

3. Numeric expectations
=======================

The generator writes one scenario per test into the test's build folder: the groups and their members, a pool of member payloads and the expected results.
Payloads are drawn from the pool by group and chunk, so every member sends the same data on every attempt of a chunk, and expected results are computed for each pool entry a group uses.
The expected value of an element is computed from the float64 sum of the scaled inputs, which is exact for both input formats.
E4M3 and E5M2 outputs are ml_dtypes casts of the sum times 2^out_scale, clamped to the largest finite value under the default policy, and bf16 and fp32 outputs are rounded once to nearest even with subnormals.
The generator also rounds the fp8 outputs itself and stops if ml_dtypes disagrees, and it stops if its overflow decision differs from the threshold table of section 6.4 of the interface specification.

The expected value of a minimum or maximum group is the fold of the members' upcast fp32 values, in rank order, with the generator's own IEEE 754-2019 minimum and maximum (a NaN operand gives 0x7FC00000, -0 is below +0, a subnormal operand is read as zero of its sign, and the result is one of the operands).
NumPy's minimum and maximum are not used, because they do not order -0 below +0.
The fold is then scaled and downcast as a sum is, and the saturated flag follows the same overflow rule.
Because the result does not depend on order, it is compared bit for bit for both input formats.
``dv/gen/kay_gen_check.py`` checks these rules before ``top_minmax_formats`` generates its scenario: fixed pairs of signed zeros, NaNs, infinities and subnormals, every pair of fp8 codes for symmetry and for a result that is an operand, 2,000 random rows in two orders against a sort, one-member folds and the downcast of -0 and of the largest values.

E4M3 inputs give exact sums, so their results are compared bit for bit.
E5M2 inputs are compared element by element within the outputs of the sum minus and plus the recursive-summation bound, and their saturated flag is left open when the bound crosses a threshold.
NaN and infinity results are exact in both cases.

An exact group's element is summed as an integer count of the grid unit 2^(in_scale - 16), taken from the ml_dtypes value of each E5M2 code.
A NaN operand or infinities of both signs give NaN, infinities of one sign give that infinity, and a zero count gives +0.
The count is rounded once to the output format with the output scale, in integer arithmetic written from the fields of each format, and an fp32 result is the count rounded to nearest even at 24 bits with the output scale applied after, as section 6.7 of the interface specification defines.
Every value is also taken through the engine's path (round to odd at 24 bits, then the downcast) and through the float64 downcast above, and the generator stops if either differs.
Results of exact groups are compared bit for bit, with an exact saturated flag and the range flag clear.
``dv/gen/kay_gen_check.py`` also checks exact sums from the specification (57,344 from 64 members, 256 + 2^-16 in fp32, 61,440 and one grid unit either side in E5M2 under both policies, opposite infinities, 1 - 1 and a lone -0), the grid count of every E5M2 code, the integer rounding against single NumPy and ml_dtypes casts of exact float64 values, and that tie columns lie on a tie or one grid unit from it.

The scenarios are listed in the following table.

================  ==================================================================================
Scenario          Groups
================  ==================================================================================
basic             One group of eight members, one per port, base near the 16-bit wrap
many              Random groups of one to eight members on random ports, every format, counts from 1 to 16 x LANES
same_cycle        Two groups with one member per port, E4M3 and E5M2
shared_port       All members on one port, two ports, and sixteen members on three ports
zeros             +0, -0, mixed zeros, x and -x, one-member and two-member groups
special           NaN inputs, infinities of one and of opposite signs, infinity with NaN
saturate          Sums just below, at and above each output format's threshold, both policies
formats           Every input and output format with scales from -64 to +63
traffic           General groups for backpressure, faults, reset and teardown, optionally faulty
reasons           One member per port, a pair with quota 1, a pair for teardown
held              One group on every port and one that avoids port 0
wide_group        Every rank of the build in one group, and a one-member group
perf              Groups of eight members, one per port, 2,048-element chunks
minmax            Minimum and maximum for each input format, output format and policy, with signed zeros, NaN, infinities and the largest values
minmax_sign       Minimum over positive rows, maximum over negative rows, one-member groups and signed zeros, both operators and input formats
same_cycle_ops    One member per port, a sum group and two minimum and two maximum groups
exact_formats     Exact E5M2 groups in every output format and policy, random data and sums around each threshold, random scales
exact_ties        Exact sums on a tie of the output format or one grid unit either side, at the top of each format and around its smallest normal value
exact_special     NaN, infinities of one and of opposite signs, zero sums, the largest value from every member, input scales of -64 and +63
exact_orders      Two exact groups, each with three twins that carry its data in shuffled member order on other ports, one payload entry per group
exact_default     Every output format and policy at the default build, and the largest value from all 64 members
================  ==================================================================================

The generator's ``--operators`` option gives the groups of the traffic and perf scenarios the sum (default), minimum or maximum, or all three in turn (``mixed``).
The minimum and maximum groups of the traffic scenario take the extreme values of the minmax scenario.
For every payload entry the generator writes a mark line with the signed-zero comparisons of the fold in ascending and in descending rank order and whether a NaN operand occurs, which the cover points read.
The ``--exact`` option makes every group of a scenario an exact E5M2 sum group with a quota of at least 2, ``--exact-groups N`` the first N groups, and ``--in-scale`` and ``--out-scale`` set the scales of every group.
An exact group is written with reduce code 4, which the host loads as CFG2.exact.
For each group of exact_orders with twins, the generator prints how many elements an fp32 sum would give differently across the members' orders.

4. Running
==========

The tests are lines of ``dv/tb/top.list``, which ``make test`` runs, and ``dv/tb/long.lst``, which holds the target measurements on the default build and a long soak and is run on its own with ``make test-long``.
Each line runs the generator into the test's build folder and then the simulator with the build parameters, the test name (``+TEST``) and its plusargs, from a random start of ``kay_inr`` on a fixed seed.
The testbench also builds under Verilator with ``--binary --timing --assert`` for coverage, and its properties avoid the sequence operators that Verilator does not check.

The plusargs of the traffic test are listed in the following table.

==============  =================================================================
Plusarg         Effect
==============  =================================================================
SKEW            Largest start skew of a member, in cycles (100)
READY           Egress mode (open, random, long or mixed)
GAPS            Idle chance before an ingress beat, per thousand
AHEAD           Open chunks a member may have before its next first send
INJECT          Faulty copies after good packets, per thousand
CORRUPT         Good packets of faulty groups sent with a fault, per thousand
LATE            Late copies after results, per thousand
DUPLICATES      Adds duplicates to the injected kinds
COUNT_FAULTS    Injects only copies with another count, with member resends
SHORT_HEADER    Header beats with only tkeep bits 15:0 set, per thousand
EXPECT_BUSY     Fails the test if no busy NACK was seen
EXPECT_ABORT    Fails the test if no abort NACK was seen
REDUCE_FAULTS   Adds contributions of another operator to the injected and corrupted kinds
==============  =================================================================

4.1 Test runner
---------------

``scripts/run_tests.py`` reads ``dv/tests.list`` and every ``dv/**/*.list`` (or only the lists given with ``--from``), selects tests by name with ``--tests`` (a substring, or a glob when the word holds ``*``, ``?`` or ``[``) and runs ``-j`` of them at a time.
A list line has seven fields separated by ``|``: name, file list, top module, seed, generator command or ``-``, simulator arguments, and the module given a random start or ``-``.
``$BUILD`` stands for the test's own folder under ``build/test``, and a ``timeout=N`` word among the arguments sets the wall-clock limit in seconds (600 by default).
The simulator command is taken from the make variables of the tool settings.

A test passes only when its log has a ``TEST PASSED`` line, no ``TEST FAILED`` line and no error or fatal line, and the simulator exits with 0.
A run-time warning that the tool settings name as failing (``SIM_FAIL_WARNINGS``, a read of a missing associative array entry) fails the test as well, because such a read returns a default value and a monitor would go on with it.
A time-out, a generator that fails or leaves a file named in the arguments missing, a missing file list and a malformed list line are failures as well.
A test named in ``dv/known_failing.txt`` that fails is reported as ``KNOWN`` with its reason and does not fail the run, and one that passes is reported as passing with a note.
The runner prints one line per test as it ends (``PASS``, ``KNOWN`` or ``FAIL`` with the reason and the test folder), then the known-failing count and the wall time, and last the count of passed and failed tests.

For the mutant runs, ``--rtl DIR`` writes the test's file lists again into its folder with ``rtl/`` replaced by a copy of the design, ``--test-dir DIR`` places the test folders elsewhere, and ``--stop-on-error`` ends each simulation at its first error (Mutation Testing, section 3).

Tests start longest first, so that a long test does not start last and leave the other cores idle at the end.
The order comes from ``dv/test_seconds.txt``, which holds the seconds of every test in the simulator and in the coverage run, and a test missing from it is taken as the longest.
The table is generated with ``scripts/run_tests.py --seconds-from LOG`` from the ``PASS`` and ``KNOWN`` lines of runner logs, where lines after a ``BUILD`` or ``MERGE`` line up to the next count line are coverage times, and a test that the logs do not name keeps its entry.
The order only changes when tests start, never what they run or how they are judged.

A generator's output is kept in ``build/generated`` under a hash of its command, with ``$BUILD`` left in place of the folder, of every Python file under ``dv/`` and of the interpreter.
A later test, coverage run or mutant run with the same hash gets a copy of the files instead of running the generator, and its ``gen.log`` names the folder they were copied from.
The output checks above apply to the copy as well, and output that contains the path of its own folder is never kept.

The mutant run records each baseline that passes with ``--record DIR`` under a hash of the test's list line, the simulator command templates and failing warnings, the simulator executable (path, size and time stamp), every file of the design copy and of ``dv/``, and the runner itself.
When ``make test`` is asked for in the same make call as ``mutants``, it runs with ``--reuse`` on these records, and a test whose hash matches is not run again.
Its folder is copied from the baseline, its log is judged again, and it is reported as ``PASS name (N s, run by the mutant baseline)`` with the baseline's time.
A difference in any of these inputs, a failed baseline or a missing record runs the test as usual.

4.2 Coverage
------------

``make coverage`` runs the tests of ``dv/tests.list`` and of every ``dv/**/*.list`` in Verilator models built with line, branch and user coverage and with assertions on.
It fails when a test fails, when the line or branch figure of the RTL falls below its limit, or when a cover point has no hit.
Tests are left out only by name or glob in ``dv/coverage/skipped.txt``, each with its reason, and the builds this leaves out are listed in section 4.2.1.

Tests of one testbench with the same build words (``-G``, ``-D``, ``-I``, ``+define+`` and ``+incdir+``) share one model.
Models are built one at a time with ``COVERAGE_BUILD_JOBS`` compiler processes (2 by default), and the tests of a model start as soon as it is built, ``JOBS`` at a time and longest first.
The model whose tests took longest in the coverage column of ``dv/test_seconds.txt`` is built first, so that its tests run while the later models build, and a model with an unmeasured test counts as the longest.
Models of equal time go in the order of their test count.
A model is kept in ``build/coverage/obj`` under a hash of its Verilator command, and a later run uses it again while it is newer than every Verilog source, file list and Verilator control file under ``rtl/`` and ``dv/``.
Every model compiles the Verilator runtime library with the same flags, so the runtime objects of the first model of a run are copied into each later model before it is compiled, and its executable is the same file as with its own runtime.
When ``coverage`` is asked for in the same make call as ``test``, it starts after the tests.

The models are compiled at ``-O0``.
An earlier run, which built a model of every top-level build at Verilator's default ``-Os`` with one compiler per core, did not finish.
Its compiler processes reached about 10 GB each, and it was stopped after 80 minutes.
At ``-Os`` the reduced model alone had compiled 20 of its 158 files after four minutes on two cores, where ``-O0`` built all of them in 99 s with a peak of 844 MB.
The tests run about as fast in the ``-O0`` models as in the simulator, so the run time is spent building the models.

The models are compiled by g++.
Clang 14 was tried in its place on commit ``1fdad36``, with its own coroutine and precompiled header flags, by running the Verilator command of the runner and then ``make -f V<top>.mk -j 1`` under ``/usr/bin/time -v``.
Its models wrote the same coverage files as the g++ models for ``top_one_group`` and ``top_same_cycle``, and the peak of one compiler process of the main top-level model fell from 2.9 GB to 1.2 GB.
Its code ran these two tests about 20 % slower, however.
On the ``tb_tree`` model with ENGINES 3 and PORTS 2, compiled by both at the same time with one job each, g++ built the whole model in 231 s of processor time, while clang had spent 318 s on the first of its four compiler jobs without finishing it.

4.2.1 Builds
~~~~~~~~~~~~

Every model of the test lists of commit ``7f929c1`` was Verilated without being compiled, and its line and branch points were listed from the generated code.
Each of the 44 models that Verilator 5.052 reads gave the same RTL points as the other builds of its testbench, and the top-level builds gave the same points as one another.
The parameter-dependent generate branches of the RTL hold continuous assignments only, which carry no point, and no ``if`` in procedural code tests a build parameter alone.
The one exception is the macro branch of ``kay_ram_1r1w.v`` (3 points), which only ``ram_macros`` reaches, and that test stays in the run.
Leaving a build out therefore loses no point of any RTL file, only the hits of its own tests.
The models of ``tb_tree``, ``tb_acc_bank`` and ``tb_bank_sched`` could not be read by Verilator in that check, so their builds were chosen by the rule below without this check.

The run keeps, for each testbench, the build that serves the most tests, the smaller one where two serve the same number, and leaves out the other builds, each of which costs a model for one or two tests.
The top-level builds other than the main one (PORTS 8, LANES 32, SLOTS 16, MAX_MEMBERS 8) and the reduced one are left out for the same reason, and the default build also because it gives the largest model.
The parameter ends (PORTS 2 and 8, LANES 32 and 128, SLOTS 8 and 64, MAX_MEMBERS 8 and 64) are still run by ``make test`` in the simulator.

The default build of ``props_work`` (``tb_egress`` with the work-queue properties) is left out as well, because it is the largest model of the run (460 s of processor time and 4.1 GB in one compiler process).
On commit ``7f2b67a`` the merged coverage of the other 89 tests has the same points and the same hit points as the merge with it, and ``props_work_small`` stays in the run.

A test of a kept build is also left out when the other tests hit every point it hits.
The coverage files of a whole run of commit ``1fdad36`` (``scripts/run_tests.py --coverage -j 4 --build-jobs 2``, 134 tests passed and the known failing ``top_buffer_wide`` not merged) were read with the runner's own ``read_points``, ``rtl_report`` and ``cover_report``.
The 15 tests of its last single-test models were also built and run alone on the same commit (``scripts/run_tests.py --coverage -j 1 --build-jobs 1 --tests NAME``), and each wrote the same coverage file as in the whole run.
The tests were chosen by a greedy weighted set cover, in which a test weighs its own run time, plus the build of its model when every test of that model leaves.
The unit tests that start a module from a random state, and ``top_reset``, ``tree_reset_leaf`` and ``tree_reset_root``, stay in the run whatever their points.
The merge of the 32 remaining coverage files with ``verilator_coverage --write`` was compared with the merge of all 134, which is the same file as the merge of the run.
Both hold the same 1,733 line and branch points of the RTL files, of which the same 1,727 are hit (703 of 705 lines and 1,024 of 1,028 branches), and the same 500 cover points, every one hit.
The summary table is the same line for line, and neither merge gives a problem.
Only the counts and the keys of single instances differ (14,063 of the 16,244 hit keys remain), and the runner counts neither.
This leaves out 102 tests and 14 models, and the run keeps 33 tests, the known failing ``top_buffer_wide`` included, in 17 models.
In that run the tests left out took 7,842 s of the 10,520 s of all tests, as wall time on a machine loaded to a load average of about 20, and the models left out took 577 s of the 2,685 s of processor time of all builds.
The whole run took 7,376 s of processor time (``/usr/bin/time -v``), 4,692 s of it outside the builds.
Taking each test's part of that as its part of the wall time, the change saves an estimated 3,500 s of testing and 577 s of building, about 55% of the coverage run.
The models that remain are listed in the following table.

==================================  =================================  =====
Testbench (file list)               Build                              Tests
==================================  =================================  =====
``tb`` (``dv/tb/tb.f``)             PORTS 8, LANES 32, SLOTS 16,       13
                                    MAX_MEMBERS 8
``tb`` (``dv/tb/tb.f``)             Reduced (2, 32, 8, 8)              3
``tb_tree``                         ENGINES 3, PORTS 2                 3
``tb_tree``                         ENGINES 1, PORTS 2                 1
``tb_tree``                         ENGINES 3, PORTS 4                 1
``tb_acc_bank``                     PORTS 2, LANES 32, SLOTS 8         1
``tb_bank_sched``                   PORTS 2, LANES 32, SLOTS 8         1
``tb_completion``                   Default                            1
``tb_control``                      Reduced                            1
``tb_tracker``                      Reduced                            1
``tb_ingress``                      LANES 32, MAX_MEMBERS 8            1
``tb_egress``                       Reduced                            1
``tb_downcast``, ``tb_exact_add``,   Default                            1 each
``tb_exact_grid``,
``tb_exact_round``
``tb_ram`` (``dv/unit/ram/tb.f``)   Default                            1
==================================  =================================  =====

All three builds of the tree testbench stay in the run.
``tree_range_chain``, which needs the PORTS 4 build for its intermediate engine, is the only test that hits ``kay_cover_tree_range.range_message.replay``, and ``tree_retry_limit`` is the only one that hits ``kay_cover_tree_events.tree_point.retry_limit``.
The models of ``tb_fp32_add``, ``tb_upcast``, ``tb_secded``, ``tb_completion_drain``, both ``tb_primitives`` file lists, ``tb_ram`` with flops and every model of ``dv/formal/formal.list`` leave the run, because the tests that stay hit all their points.

4.2.2 Pass and fail
~~~~~~~~~~~~~~~~~~~

A test passes on the rules of section 4.1, and its coverage file is then merged with ``verilator_coverage`` into ``build/coverage/coverage.dat``.
The model is started with ``+verilator+error+limit+1000000``, because a failed assertion would otherwise stop it before it writes its coverage file, but such a test still fails.
The coverage file of a test that fails is never merged.
A test named in ``dv/known_failing.txt`` or in ``dv/coverage/known_failing.txt`` (tests that fail only in the Verilator models) is reported as ``KNOWN`` when it fails and does not fail the run.
It counts as a pass and is merged only when it passes, and it is then reported with a note so that its entry can be removed.
Both lists may be empty.

The run also fails in the following cases:

* A model does not build, or a test writes no coverage file.
* An entry of ``skipped.txt``, ``known_failing.txt`` or ``cover_waivers.txt`` in ``dv/coverage/`` has no reason, or names no test or no cover point.
* The coverage files cannot be merged, or a line of the merged file cannot be read.

4.2.3 Line and branch figures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures are counted per RTL file from the merged file, written to ``build/coverage/summary.txt`` and printed at the end of the run.
Verilator counts a line point per block of statements or case item and a branch point per arm of an ``if`` or ``?:``.
A point is counted once per place in the source and is hit when any instance or build of its module hit it.
Continuous assignments carry no point, so a file made mostly of them (``kay_acc_bank.v``) has few points.

The run fails unless at least 90% of the line points and 90% of the branch points of all RTL files together are hit.
Files below 90% are marked in the summary but do not fail the run on their own.
A run limited with ``TESTS`` is judged in the same way, so it normally fails these checks.

4.2.4 Exclusions
~~~~~~~~~~~~~~~~

A point is excluded only when no test can reach it, and every exclusion carries its reason beside it.
Exclusions sit in ``dv/coverage/coverage.vlt``, or as a ``// verilator coverage_off`` and ``// verilator coverage_on`` pair in the RTL where a line range would move with edits of the file.
The file also turns off the line and branch points of every file under ``dv/``.
Verilator 5.052 keeps the cover properties and covergroup bins of those files, as a small example built with the same control file showed, so the cover point report is not affected.

The exclusions are listed in the following table.

==========================  ======================  ================================================================
File                        Place                   Reason
==========================  ======================  ================================================================
``kay_secded_enc.v``        ``data_position``,      Functions that compute constant masks for localparams during
                            ``cover_mask``          elaboration, which Verilator counts but never runs
``kay_secded_dec.v``        ``data_position``,      As for the encoder
                            ``cover_mask``
``kay_regs.v``              Default arm of the      ``rd_state_reg`` holds only ``RD_IDLE`` to ``RD_RESPOND`` after
                            read state machine      reset
==========================  ======================  ================================================================

4.2.5 Cover points
~~~~~~~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in the bound checkers, the testbench and the tree testbench, and covergroups of the testbench compiled with ``--coverage-user``.
Because ``get_coverage()`` returns 0 in Verilator, the run reads every point from the merged coverage file, prints it with its count, writes the list to ``build/coverage/cover_points.txt``, and fails when a point has no hit.
Verilator writes a cover property as a point of type ``user`` under its label, and each covergroup bin as a point of type ``covergroup`` named ``covergroup.coverpoint.bin``, and the report uses these names as they are.
A point that cannot be hit by the tests is listed in ``dv/coverage/cover_waivers.txt`` (a name or glob, then the reason), which is mirrored into the known issues.

Cover points must be named as follows, and the run fails on a point named otherwise:

* Every ``cover property`` carries a label beginning with ``c_`` (``c_forward_spacing_3``), and the label is its name in the report.
* A covergroup is named ``kay_cover_<area>`` and has named coverpoints, crosses and bins.
  A bin is reported as ``covergroup.coverpoint.bin`` and a cross bin as ``covergroup.cross.bin``, with the bin names that Verilator forms (``kay_cover_results.formats.e4m3_x_fp32``, and ``kay_cover_counters.counter.counters[3]`` for an array of bins).

A name is one point, and its counts are summed over the instances of a checker and over the builds, so a label must belong to one statement only.
The run fails when a name is found at two places in the source.
Only plain crosses can be used, because Verilator ignores ``binsof``.
Note that Verilator 5.052 gives a coverpoint without bins 64 automatic bins spread over the whole range of its type, even for an enum (``auto_0`` to ``auto_63``), so every enum value of a small enum falls into ``auto_0``.
An enum coverpoint must therefore name a bin for each value.

4.2.6 Verilator limits
~~~~~~~~~~~~~~~~~~~~~~

Three defects of Verilator 5.052 made tests fail in its models only, and the testbench and checkers are written around them.
Each case was reduced to a small module that fails in Verilator and passes in the simulator.

* ``$past`` and ``$stable`` of a net declared inside a generate loop use one register for every copy of the loop, which holds the first copy's value.
  Every copy after the first then compares its signal with the history of copy 0, so ``a_blocked_1`` and ``a_blocked_2`` of the bank-scheduler checker and ``a_hold`` of the port assertions failed, and a real fault of a later copy could pass.
  Checkers therefore take ``$past`` and ``$stable`` of an indexed slice of a port (``op_addr[bank*ADDR_W+:ADDR_W]``), never of a loop-local net.
  With the blocking of ``kay_lane`` removed, or with an egress beat changed while stalled, in copies of the RTL, the simulator still fails these assertions.
* The index of a compound assignment is evaluated twice, so ``keep[$urandom_range(LANES - 1)] ^= 1'b1`` read one lane and wrote another.
  This left a packet of ``ingress_buffer_random`` with its correct ``tkeep``, which was accepted where the testbench expected a drop.
  A random index is drawn into a variable first.
* A nonblocking write made after a semaphore wait is lost when an earlier write to the same variable is pending in that time step.
  The completion testbench lost every contribution after a chunk's first in this way, and ``a_retire_counted`` failed.
  Its input pulses are now written once, for the cycle in which they are valid.

4.3 Coverage results
--------------------

The figures below come from the ``make coverage`` step of the CI command (``.ci/run``) on a clean clone of commit ``13c43ff``, run on two cores (section 4.4.3).
It built 17 models and ran 33 tests, 32 of which passed and were merged, and the known failing ``top_buffer_wide`` was not merged.
The CI command on commit ``1fdad36``, which has the same RTL and tests and ran 135 tests in 31 models, gave the same figures, point for point (section 4.2.1).

Lines reached 99.7% and branches 99.6% of the RTL, above the limit of 90% each, and no file is below 90%.
The points missed are two lines and one branch of the tree exchange in ``kay_completion_tree.v``, the saturation of the uncorrectable-error counter in ``kay_stats.v``, and the whole-window advance of ``kay_tracker_decide.v`` (two branches), as in release 1.2.
Every one of the 500 cover points of the report was hit, and ``dv/coverage/cover_waivers.txt`` listed none.

The line and branch figures per RTL file are listed in the following table.

================================  ==================  ==================
File                              Line points hit     Branch points hit
================================  ==================  ==================
``kay_acc_bank.v``                17 of 17            46 of 46
``kay_bank_sched.v``              3 of 3              6 of 6
``kay_chunk_tracker.v``           12 of 12            28 of 28
``kay_completion.v``              11 of 11            8 of 8
``kay_completion_finish.v``       8 of 8              8 of 8
``kay_completion_local.v``        33 of 33            40 of 40
``kay_completion_request.v``      8 of 8              16 of 16
``kay_completion_timer.v``        6 of 6              16 of 16
``kay_completion_tree.v``         21 of 23            23 of 24
``kay_downcast.v``                6 of 6              none
``kay_downcast_elem.v``           29 of 29            8 of 8
``kay_egress.v``                  10 of 10            34 of 34
``kay_egress_copy.v``             22 of 22            18 of 18
``kay_egress_sender.v``           27 of 27            42 of 42
``kay_exact_add.v``               3 of 3              10 of 10
``kay_exact_grid.v``              2 of 2              18 of 18
``kay_exact_round.v``             3 of 3              30 of 30
``kay_fifo.v``                    7 of 7              20 of 20
``kay_first_error.v``             9 of 9              14 of 14
``kay_fp32_add.v``                4 of 4              46 of 46
``kay_group_table.v``             38 of 38            86 of 86
``kay_ingress.v``                 44 of 44            70 of 70
``kay_lane.v``                    31 of 31            64 of 64
``kay_load_check.v``              8 of 8              4 of 4
``kay_lookup_arb.v``              5 of 5              6 of 6
``kay_phase.v``                   4 of 4              none
``kay_pkt_buffer.v``              4 of 4              4 of 4
``kay_ram_1r1w.v``                2 of 2              6 of 6
``kay_regs.v``                    78 of 78            54 of 54
``kay_replicator.v``              41 of 41            32 of 32
``kay_result_xbar.v``             14 of 14            6 of 6
``kay_rotator.v``                 4 of 4              6 of 6
``kay_rr_arb.v``                  2 of 2              4 of 4
``kay_sat_check.v``               1 of 1              none
``kay_sat_check_elem.v``          6 of 6              none
``kay_stats.v``                   12 of 12            15 of 16
``kay_stats_group.v``             18 of 18            10 of 10
``kay_stats_port.v``              6 of 6              12 of 12
``kay_stats_port2.v``             5 of 5              4 of 4
``kay_stats_record.v``            11 of 11            10 of 10
``kay_stats_rmw.v``               8 of 8              20 of 20
``kay_tracker_decide.v``          45 of 45            80 of 82
``kay_tracker_groups.v``          4 of 4              10 of 10
``kay_tracker_slots.v``           33 of 33            18 of 18
``kay_upcast.v``                  1 of 1              none
``kay_upcast_elem.v``             17 of 17            44 of 44
``kay_work_marks.v``              6 of 6              6 of 6
``kay_work_port.v``               14 of 14            22 of 22
All RTL                           703 of 705 (99.7%)  1,024 of 1,028 (99.6%)
================================  ==================  ==================

The coverage step of the CI command on all eight cores of commit ``c77fcf2`` gave 99.9% of the RTL's lines (805 of 806) and 99.5% of its branches (1,170 of 1,176).
The line missed is in ``kay_completion_tree.v``, and the branches missed are in ``kay_completion_link.v`` (two), ``kay_completion_timer.v``, ``kay_stats.v`` and ``kay_tracker_decide.v`` (two).
Every one of its 645 cover points was hit except the three 64-member bins of ``kay_cover_owner``, which are waived in ``dv/coverage/cover_waivers.txt``.
The tests left out of this run are listed in ``dv/coverage/skipped.txt``, and the comparison of its merge with a merge of every test was not made again (known issue KI-28).

4.4 CI run time
---------------

The CI command must finish within 120 minutes on two cores with 24 GiB, and the team keeps it within 90 minutes there, so that later features have room.
Make runs the lint, elaboration and proof jobs and the mutant run side by side, ``JOBS`` at a time, and the mutant run keeps ``JOBS`` tests of its own going.
The tests start when these have ended, and the coverage run starts after the tests.
On a two-core machine ``JOBS`` is 2.

Each run below was made on a clean clone with ``/usr/bin/time -v`` around it, and each two-core run was limited to two cores with ``taskset``, so that ``nproc`` and with it ``JOBS`` gave 2.
The other cores of the eight-core machine ran other work during the two-core runs.
The stage boundaries are the time stamps of the lines that end each stage in the log, and the processor time of a stage is the busy time of the two cores between them, read from ``/proc/stat`` every five seconds.

4.4.1 Two-core run before the reductions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` on commit ``1fdad36`` (release 1.3 with its documents) took 125 min 20 s of wall time on cores 0 and 1, over the limit of 120 minutes.
It used 239 min of processor time (13,931 s user and 435 s system) with a peak of 4.4 GB, and every check passed.
The stages are listed in the following table.

==============================  =========  ==============  ====================================================
Stage                           Wall time  Processor time  Longest jobs
==============================  =========  ==============  ====================================================
lint, elab, formal and mutants  33.0 min   about 3,700 s   ``kay_completion.reach`` (328 s), mutant rows 31 and
                                                           117 (89 s and 81 s)
test                            23.4 min   2,779 s         ``top_exact_default`` (128 s), ``tree_exact_chain``
                                                           (91 s)
coverage                        69.0 min   7,885 s         ``tree_exact_chain`` (389 s), model of ``tb_tree``
                                                           with ENGINES 3 and PORTS 4 (617 s of processor time)
==============================  =========  ==============  ====================================================

The first stage was also measured one target at a time on two cores of the same commit.
``make lint elab`` took 1,052 s of processor time (528 s of wall time, 4.4 GB for Verilator on the default build), the 30 proofs 1,381 s summed over one-core runs of each job, and the mutant run 1,559 s to 1,868 s in two runs (1,122 s and 1,241 s of wall time).
The mutant rows of ``tracker_default`` and ``egress_default`` made up 1,255 s of the 2,116 s that the run's rows took, because every killed row ran its test to the end.

4.4.2 Reductions
~~~~~~~~~~~~~~~~

No test, mutant row, proof, lint build, elaboration, cover point or threshold was dropped, and every test keeps its stimulus, seed and checks and still runs in the simulator with every assertion on.
The following changes cut the processor time:

* The coverage run leaves out 102 tests whose points the 33 others hit, and with them 14 models (section 4.2.1).
  The merged line, branch and cover-point figures are the same with and without them.
* A mutant run ends at its first error, and 96 rows name a faster test of their unit that also kills them (Mutation Testing, sections 3 and 4.1).
  The mutant run fell from 1,559 s of processor time to 168 s (88 s of wall time, ``scripts/mutants.py run -j 2`` on cores 2 and 3 of commit ``1b607d1``, which has the same RTL, tests and table).
* ``make test`` takes the verdicts of the mutant baselines that ran the same test on the same inputs in the same make call (section 4.1), 17 tests in the run below.
* Generator output is copied for a later run of the same command (section 4.1).
* Six proof jobs moved from Yices to Bitwuzla, and the tree-mode completion run from ``abc bmc3`` to ``smtbmc`` with Bitwuzla, with the same properties and depths (Formal Proofs, section 2.10).
  The accumulator bank proof now runs to depth 20, the depth that the proof document states, where it had run to 18.
* Verilator lint runs without its DFG passes, which give no warning (section 4.2 and the ``Makefile``).
  ``make lint elab`` fell to 747 s of processor time, 375 s of wall time and 3.3 GB on two cores.
* Tests, coverage models and proofs start longest first, from ``dv/test_seconds.txt`` and the order of ``FORMAL_JOBS``.
* The simulator runs each test on one thread (section 4.4.4).

4.4.3 Runs after the reductions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` on commit ``13c43ff``, which has the RTL and tests of ``1fdad36``, took 64 min 1 s of wall time on cores 4 and 5.
It used 122 min of processor time (7,007 s user and 299 s system) with a peak of 3.3 GB, and every check passed with the same results as before.
The stages are listed in the following table.

==============================  =========  ==============  ====================================================
Stage                           Wall time  Processor time  Longest jobs
==============================  =========  ==============  ====================================================
lint, elab, formal and mutants  16.0 min   1,903 s         ``kay_acc_bank.lanes1`` (231 s), mutant row 58
                                                           (7 s)
test                            20.0 min   2,393 s         ``top_exact_default`` (101 s), ``tree_exact_chain``
                                                           (83 s)
coverage                        28.0 min   3,021 s         ``tree_reset_root`` (179 s), model of ``tb_tree``
                                                           with ENGINES 3 and PORTS 4 (541 s of processor time)
==============================  =========  ==============  ====================================================

The same command on all eight cores of the machine, with nothing else running, took 33 min 28 s of wall time and 136 min of processor time (7,729 s user and 404 s system) with a peak of 3.3 GB.
Its first stage ended 5.5 min in, the tests 12.1 min in, and the coverage run took the remaining 21.4 min, because its models are built one at a time with two compiler processes each.

The coverage run alone (``make coverage`` on cores 6 and 7 of the same commit) took 29 min 38 s with 3,228 s of processor time and a peak of 3.0 GB.
Its longest builds were the ``tb_tree`` models with ENGINES 3 and PORTS 4 and 2 (532 s and 367 s of processor time) and the main top-level model (366 s).

A new top-level test adds about 10 to 30 s of processor time to ``make test``, and as much to the coverage run until a comparison of merges (section 4.2.1) shows that it can leave that run.
Note that the release 1.0 run took 192 min of processor time on eight cores while a layout run shared the machine, and that release 1.1 took 60 min 20 s on two cores of commit ``d543297`` with 117 min of processor time.
Processor time depends on the load of the other cores, and one test took between 10 and 18 s in repeated runs, so the figures hold to about 30%.

With the second tree, the voided partials and the tests of a result crossing a local abort, ``.ci/run`` on commit ``b548333`` took 91 min 27 s of wall time on cores 0 and 1 and 180 min of processor time (10,445 s user and 339 s system) with a peak of 3.4 GB, while the other six cores were idle for all but its last minutes.
Its first stage took 12.9 min, the tests the next 34.7 min, and the coverage run the remaining 43.8 min.
The run failed in the coverage step, because ``tree_cross_bound`` and ``tree_cross_link_timeout`` ran over their limit of 300 s of wall time in the coverage model, and every other check passed.
Those two rows now have a limit of 600 s and every crossing sweep is about 30% shorter.
The two-core time of the shortened tests was not measured (known issue KI-29).

4.4.4 Test processor time
~~~~~~~~~~~~~~~~~~~~~~~~~

Fifteen tests expected to be the longest (the default builds, the exact tree tests and the top-level tests that took longest in the coverage run) were measured one at a time on one core of commit ``1fdad36``.
The command was ``taskset -c 7 /usr/bin/time python3 scripts/run_tests.py -j 1 --tests NAME``, while other work loaded the machine to a load average of about 20.
The generator was timed again alone with the command at the head of its ``gen.log``, and the start-up with the simulator command at the head of ``sim.log`` stopped after ten ticks.
The simulation is the rest, runner included.
Processor time and peak memory depend on the load, and a repeat of ``top_param_default`` with the load average near 7 took 76.7 s and 1.3 GB.
The user and system times are added in the following table.

===========================  =========  =============  ============  ==============  ===========
Test                         Total (s)  Generator (s)  Start-up (s)  Simulation (s)  Peak memory
===========================  =========  =============  ============  ==============  ===========
``top_exact_default``            110.8            2.0          12.8            96.0  3.1 GB
``top_param_default``            105.0            1.1          11.2            92.7  3.1 GB
``top_new_default``               89.4            1.6          11.9            75.9  1.2 GB
``tree_exact_chain``              60.4            3.5           4.9            52.0  1.5 GB
``top_timeout_race``              21.4            1.2           3.9            16.3  0.7 GB
``top_faults_random``             18.2            1.3           3.1            13.8  0.7 GB
``top_drop_reasons``              17.8            0.8           2.9            14.1  0.7 GB
``top_mixed_formats``             17.5            1.4           3.9            12.3  0.7 GB
``top_param_members64``           17.2            1.4           4.0            11.9  0.7 GB
``tree_exact_leaf_results``       15.8            8.3           1.9             5.7  0.5 GB
``top_zeros``                     15.7            1.0           2.9            11.8  0.7 GB
``acc_bank``                      12.1           none           0.5            11.6  0.6 GB
``egress_default``                 8.7            0.8           1.0             6.8  0.5 GB
``tracker_default``                6.8           none           0.3             6.5  0.2 GB
``control``                        1.4           none           0.2             1.2  0.2 GB
===========================  =========  =============  ============  ==============  ===========

Nearly all of a test's time is the simulator's evaluation of the design.
``top_param_default`` runs 3,479 cycles with 32 results in 93 s, about 27 ms a cycle, and the default builds take 11 to 13 s to start.
The exception is ``tree_exact_leaf_results``, whose generator checks its own rounding with exact fractions, and a Python profile of the generator put about half of its time in that check.
The unit tests ``acc_bank``, ``egress_default``, ``tracker_default`` and ``control`` took 1 to 12 s each, so they are not among the longest tests on this machine.

The testbench code is cheap beside the design.
Each of the following figures is from one run of ``top_one_group`` with ``/usr/bin/time`` on the command of its ``sim.log``, on one thread.
Leaving the memory-fault taps of ``tb.sv`` out (``+define+KAY_NETLIST``) changed it from 14.7 to 14.9 s, and a run without the random start state took 14.2 s.
The checkers' assertions cost about 12% of it, measured with them left out, and they stay on.
The testbenches make no ``randomize()`` call.
In a small module run in the simulator alone, ten million single-bit assignments in loops took 0.03 s, and 17 processes waking on each of 200,000 clock edges took 0.05 s.
The bit loops of the packet masks, the queue searches of the drivers and the per-cycle polling of the watchdog therefore cost well under a second a test, and the testbench was left as it was.

The simulator runs each test on one thread.
With two tests on two cores this took less wall time in five paired runs of five and less processor time in four, and on one core it made no difference (section 6 of ``tools/README.rst``).

5. Tests
========

Unless noted, a test uses PORTS 8, LANES 32, SLOTS 16 and MAX_MEMBERS 8, and ends with the model's counter and chunk checks.
The tests of ``dv/tb/top.list`` are listed in the following table.

========================  =======================================================================================
Test                      Checks
========================  =======================================================================================
top_one_group             One group end to end, 24 chunks across the chunk-number wrap, three open chunks per member
top_many_groups           Twelve random groups interleaved with skew up to 300 cycles
top_same_cycle            Every member of a chunk with its last beat in one cycle, E4M3 and E5M2
top_shared_port           Several members of one chunk on one port, results in ascending rank order
top_zeros                 +0 plus -0, x plus -x, a lone -0, in every output format
top_nan_inf               NaN and infinities, opposite infinities giving NaN, in every output format
top_nan_inf_rows          Whole contributions of NaN, and of opposite infinities in E5M2, so that every lane of an add is special
top_saturate              Saturation flag and values at each threshold, under both policies
top_formats               Every input and output format with scales from -64 to +63
top_backpressure_random   Random tready on every egress port and idle ingress beats
top_backpressure_long     Long holds on every egress port
top_drop_reasons          Each ingress fault on every port, duplicate, late, count mismatch, before and beyond the window, quota, draining, unknown after free, the group_freed interrupt
top_busy_quota            Busy NACKs from flooding members with SLOTS 8 and quota 2, after which every chunk completes
top_timeout_abort         One member of every third chunk held past the timeout, so the chunk is aborted, resent and counted once
top_timeout_race          The last member swept across the timeout in 1-cycle steps from timeout - 8, over 40 chunks
top_copy_race             A repeated copy swept from before the last member to during the result copy
top_teardown              Teardown of two groups with chunks open, free and interrupt, a new load with the next generation
top_held_port             Port 0 held for 6,000 cycles while its members are refused, with at most eight NACKs waiting, no ingress port stalled, an all-chunks busy NACK after the release, and other groups going on
top_short_packets         One-element packets on every port, random egress, 3% corruption in two groups with timeout 400
top_faults_random         Random faulty copies, duplicates and late copies with random egress and ingress gaps
top_count_faults          Copies with another count, which are dropped as length on a hit and otherwise take the slot, so the chunk recovers through its timeout
top_lost_tlast            A lost tlast on every port, counted once as length, the port carries on
top_reset                 Reset three times in mid-traffic, the first for a single edge, outputs low in reset, a packet on every port and a register read in the first cycle after it, INT_ENABLE cleared
top_registers             ID, BUILD, STATUS, unmapped SLVERR, ignored strobes, every LOAD refusal, READ back, reserved registers, staging writes behind a command, COUNTER_CLR
top_control_churn         A spare group loaded, read back and torn down over and over, with read-back of busy groups and counter reads, all under traffic
top_format_registers      VERSION 0x00000104, CFG2 bits 4 and 5 staged and read back, LOAD of every input format code with FP16 results and of every output format code with MX E4M3 inputs, in_fmt 2 and 7 and out_fmt 5 to 7 refused with cmd_refused and the irq, READ of the three-bit formats over other staged codes, a clear record after each LOAD, and a BF16 LOAD with the CFG2 format bits zero
top_param_reduced         PORTS 2, LANES 32, SLOTS 8, MAX_MEMBERS 8
top_param_ports2          PORTS 2 with random egress
top_param_slots64         SLOTS 64, quota 16, skew up to 600 cycles
top_param_members64       MAX_MEMBERS 64, one group of all 64 ranks
top_param_lanes128        LANES 128 with PORTS 2, SLOTS 8, MAX_MEMBERS 8
top_param_default         The default build (8, 128, 64, 64)
top_drop_burst            Sixteen rounds of one drop on every port in one cycle for one group, with a late decision for that group, then 40 back-to-back drops per port; every drop counted per port and per group
top_status                Status packets and completion records for clean, saturated, aborted and saturated-and-aborted groups, one group with epoch 0x5A
top_status_held           LOAD refused while a status packet waits at a held port, accepted once it has left
top_first_error           First capture with every field, more, clear and re-arm, drops on three ports in one cycle, the clear swept across an error, the interrupt
top_counter_clear         COUNTER_CLR swept across a stream of drops at 12 offsets
top_load_marks            Refusals at a held port, teardown, LOAD with new members after the last status packet; no all-chunks NACK of the old context
top_ecc_single            A single-bit flip in the accumulator array, corrected and counted, results right
top_ecc_acc_double        A double-bit flip in an accumulator row aborts the chunk, and its resend completes with the right result
top_ecc_result_double     A double-bit flip in a result slice sets tuser and the ecc_error flag on the packets of that copy
top_ecc_result_single     A single-bit flip in a result slice, corrected once per copy and counted, no flag, results right
top_abort_bound           Every slot expires together, and each abort lands within the bound of interface section 5.6
top_work_full             One group with quota SLOTS fills every slot while port 0 is held, and that port's work queue reaches SLOTS - 6
top_work_queue            Port 0 held behind four results and an all-chunks busy NACK while SLOTS more chunks complete, so its work queue holds SLOTS - 1, every result and NACK checked after the release
top_copy_peak             Chunks with 16-row fp32 results and one-row E4M3 results complete in turn while port 0 is held, every result checked after the release
top_minmax_formats        Minimum and maximum for E4M3 and E5M2 inputs, every output format and both policies, with +0 and -0 in both orders, NaN, infinities and the largest values, after the generator's rule check
top_minmax_sign           Minimum over all-positive rows, maximum over all-negative rows, one-member groups and signed zeros, with members sent one at a time in ascending and in descending rank order
top_minmax_same_cycle     Every member's last beat in one cycle for sum, minimum and maximum groups
top_reduce_mismatch       A first copy of another operator from every member of six groups, dropped and counted as format per port and per group, the chunks completing from the good copies, then random copies of another operator
top_mixed_operators       Sum, minimum and maximum groups interleaved with skew up to 400 cycles, random egress, 2% corrupted packets including other operators, timeout 1,500
top_wide_formats          BF16 and FP16 inputs with every output format, both policies and scales from -64 to +63, and FP16 results of E4M3 and E5M2 inputs, at PORTS 2 and SLOTS 8, after the generator's rule check
top_mx_formats            The same for MX E4M3 and MX E5M2 inputs with random block scales, with and without header keep beyond the scale bytes
top_new_saturate          The output thresholds of every new input format in every output format, FP16 overflow under both policies
top_new_special           Zeros of both signs, NaN and infinities in the new input formats, E8M0 scale 255
top_new_minmax            Minimum and maximum over the new input formats
top_range                 BF16 and MX elements clamped and flushed by the upcast, opposite clamped values summing to +0, BF16 sums overflowing in the accumulator under both policies, MX scales 0, 127, 254 and 255, the range flag of every result
top_subnormal             BF16 subnormals with a positive input scale, FP16 subnormal inputs and FP16 subnormal results
top_format_faults         16-bit and MX packets with tuser on the header, a middle and the last beat, a payload beat short or long, a wrong last-beat tkeep, an MX scale byte without tkeep (keep, not length), and a format mismatch of the same size
top_buffer_wide           All eight members of two BF16 and FP16 groups on port 0 with back-to-back 33-beat packets and port 0's egress held for 3,000 cycles, every result checked; it also expects tready to fall, which it does not (known failing)
top_mixed_formats         All six input formats across twelve groups, skew, random egress, 2% corrupted packets, timeout 1,500
top_new_default           The four new input formats at the default build (8, 128, 64, 64), left out of the coverage run like top_param_default
top_exact_formats         Exact E5M2 groups in every output format under both policies with random scales, at PORTS 2 and SLOTS 8, after the generator's rule check
top_exact_ties            Exact sums on ties of every output format and one grid unit either side, many of them decided only by the engine's sticky bit, at PORTS 2 and SLOTS 8
top_exact_special         NaN, infinities of either sign and opposite infinities, zero sums from x and -x and from -0, the largest value from every member in range and overflowing, input scales of -64 and +63 under both policies, at PORTS 2 and SLOTS 8
top_exact_orders          The same data in eight member orders for each of two group families (ascending and descending rank in a group and three shuffled twins on other ports), every result bit for bit
top_exact_default         Every output format and policy at the default build, and 57,344 of either sign from all 64 members (3,670,016 exact), left out of the coverage run
top_exact_mixed           Four exact groups among sum, minimum and maximum groups, skew up to 400 cycles, random egress, ingress gaps, 2% corrupted packets including other operators, timeout 1,500
top_exact_busy            At PORTS 2 and SLOTS 8, ordinary chunks leave one free slot in every pair, so an exact miss is refused busy twice and taken once a pair is free; a third exact chunk of a group at quota 4 refused, and exact groups at quota 2 and 3 refused at their quota with pairs free; four exact chunks hold every slot and an ordinary miss is refused; every busy counter step predicted by the ledger
top_exact_reuse           At PORTS 2 and SLOTS 8, exact chunks in pairs last held by two ordinary chunks, ordinary chunks in both halves of freed exact pairs, and a mixed sequence with an exact miss beside a half-used pair, every result checked
top_exact_ecc             A single-bit and then a double-bit flip in the even and in the odd half of an exact chunk's accumulator word: corrected and counted, or counted, captured and aborted with a right result after the resend
top_exact_teardown        Teardown of an exact and an ordinary group with exact chunks waiting, both loaded again at new bases and run; reset with exact chunks waiting, then SLOTS/2 exact chunks of one group at once and the next one refused
top_exact_registers       VERSION 0x00000104, CFG2 bits 6, 8 and 9 staged and read back, LOAD with the exact flag refused for every other input format, for minimum and maximum and for quota 1, each context taken without the flag, exact E5M2 sums taken in every output format at quota 2 and SLOTS, READ of every group's CFG2 over another staged value
top_exact_mismatch        Copies whose exact flag or operator differs from their group's, ahead of the good copies of every chunk of two exact and four other groups, counted as format per port and per group; the good first copies carry an output format in bits 77:75 and are taken
top_reserved_opcode       Every reserved opcode (7 to 15) from each member in turn at the default build (8, 128, 64, 64), header-only and with payload beats, at counts 0, 1 and 16 x LANES, each counted as protocol on its port and as a fault of its group and nowhere else and captured as reason 4, then a burst whose first packet stays captured with more set, with chunks of the group completing before and after
top_reserved_op_reduced   The same at PORTS 2, LANES 32, SLOTS 8 and MAX_MEMBERS 8
========================  =======================================================================================

top_registers and top_control_churn load sum, minimum and maximum groups.
top_registers also checks that CFG2 holds each staged code, that LOAD refuses operator 3, and that READ returns every group's operator over another staged value, and top_control_churn reads CFG2 back under traffic.

The array flips of the ECC tests go through hierarchical references into the RAM wrapper instances of the banks, never through a switch in the design.

The tests of ``dv/tb/long.lst`` are listed in the following table, and the target tests run the default build.

=============================  ========================================================================================
Test                           Measurement
=============================  ========================================================================================
top_perf_throughput            Accepted over offered packets in 20,000 cycles, for 32 groups of eight with one member per port, 2,048-element E4M3 chunks back to back, skew up to 800 cycles and the egress open
top_perf_latency               Cycles from the last beat of the final contribution to the first result beat on every member port, for a lone final contribution 200 cycles after the others and for all members in one cycle
top_perf_robustness            Clean-group completions in 6,000 cycles with 2% of all offered packets corrupted, all of them in the four faulty groups, against the same run without faults before a reset, for 16 groups of eight
top_perf_robustness_every      The same with every member corrupting 2% of its packets, reported without a limit
top_perf_throughput_max        As top_perf_throughput with every group a maximum group
top_perf_latency_min           As top_perf_latency with both groups minimum groups
top_soak_mixed                 A soak of 16 random groups with 40 chunks each at LANES 32, faulty copies, late copies and duplicates, mixed egress modes, ingress gaps and short header keeps
top_perf_throughput_mx         As top_perf_throughput with MX E4M3 contributions
top_perf_throughput_bf16       As top_perf_throughput with BF16 contributions, 33-beat packets
top_perf_latency_formats       As top_perf_latency for each of the six input formats under each operator
top_perf_throughput_exact      As top_perf_throughput with every group an exact E5M2 sum group and skew up to 400 cycles
top_perf_throughput_exact_800  The same with skew up to 800 cycles, reported without a limit (``+REPORT_ONLY``)
top_perf_latency_exact         As top_perf_latency with both groups exact E5M2 sum groups
top_perf_throughput_scatter    As top_perf_throughput with every group a reduce-scatter group of ranks 0 to 7
top_perf_gather                Result beats delivered over N result packets for every contribution accepted in 20,000 cycles, for one all-gather group of eight with one member per port and quota 16, each member sending one 2,048-element E4M3 chunk it owns in every 136 cycles at a random offset within the period, skew up to 400 cycles, output scale 0 and the egress open
top_perf_gather_gaps           The same with random gaps between a member's chunks whose mean keeps one chunk per 136 cycles, reported without a limit
top_perf_gather_flood          The same with every member sending back to back with up to eight chunks open, held back by busy NACKs, reported without a limit
top_perf_gather_corrupt        As top_perf_gather with 2% of packets corrupted and a resend after 1,000 cycles without an answer, reported without a limit; no result may be wrong and every chunk must complete
top_perf_latency_scatter       Cycles from the last beat of a reduce-scatter chunk's final contribution, 200 cycles after the others, to the first result beat on the owner's port, with each rank sending last in turn
top_perf_latency_gather        Cycles from the last beat of an all-gather chunk's contribution to the first result beat on every member port
=============================  ========================================================================================

At eight members and one chunk per member every 136 cycles, each egress port must send eight 17-beat result packets in every 136 cycles, which is its line rate.
The all-gather tests count the result beats that leave the egress ports.
The members send nothing new after 20,000 cycles, and a result beat counts as delivered when it leaves within 64 cycles (the latency limit) of the last beat of the last contribution.
The accepted counters are read 300 cycles after that beat, and every accepted contribution owes N result packets.
The same runs also report the contributions accepted and refused busy.

6. Cover points
===============

Cover points on internal events are ``cover property`` statements in bound cover modules (``dv/checkers/kay_*_cover.sv``) and in the coverage block of ``kay_control_checker``, which see the unit's own signals.
The cover modules of the tracker, completion, control and egress units are bound in their unit tests as well as in the top-level and tree tests.
Cover points seen at the ports are covergroups of the testbenches (``dv/tb/kay_tb_cover.svh`` and ``dv/tree/kay_tree_cover.svh``), sampled from what the testbench sent and saw.
Every property label begins with ``c_``, and a label that appears in several instances or builds is one point.
A covergroup bin is named covergroup.coverpoint.bin, and a row that names a coverpoint or a cross stands for each of its bins.
The tests that hit each point were read from the Verilator coverage files described in section 6.8, and where many tests hit a point, a few are named.

6.1 Corner cases
----------------

The corner cases of the requirements are covered by the points in the following table.

==================================================  ==============================================================  ==============================================
Point                                               Meaning                                                         Tests
==================================================  ==============================================================  ==============================================
``kay_cover_events.event_point.same_cycle``         Every member's last beat of a chunk in one cycle                top_same_cycle
``c_contribution_during_readout``                   A contribution hits a full slot whose result is being copied    top_faults_random, top_backpressure_random,
                                                    out                                                             top_count_faults
``c_timeout_at_last_member``                        The timeout scanner reaches an open slot in the cycle that its  top_timeout_race, top_short_packets
                                                    last member arrives
``c_abort_meets_last_member``                       A timeout's abort request waits at the tracker while the last   tracker_abort_meets
                                                    member of its slot is decided
``kay_cover_events.event_point.race_completed``     A last member near the timeout completes the chunk              top_timeout_race
``kay_cover_events.event_point.race_aborted``       A last member near the timeout finds the chunk aborted          top_timeout_race
``c_add_opposite_zeros``                            +0 plus -0 in a lane of an add                                  top_zeros and most traffic tests
``c_add_cancel``                                    x plus -x (x finite and not zero) in a lane of an add           top_zeros and most traffic tests
``c_teardown_in_flight``                            Teardown of an active group that holds slots                    top_teardown, top_drop_reasons, top_load_marks
``kay_cover_events.event_point.teardown_inflight``  A result of a group after its teardown was written              top_teardown, top_load_marks
``kay_cover_events.event_point.group_freed``        A torn-down group freed with the interrupt                      top_teardown
==================================================  ==============================================================  ==============================================

6.2 Drops, NACKs and refusals
-----------------------------

The drop and refusal counters of a port are sampled at every read of them, and NACKs as they leave the engine.
These points are listed in the following table.

================================================  ==============================================================  ==============================================
Point                                             Meaning                                                         Tests
================================================  ==============================================================  ==============================================
``kay_cover_drops.port_reason``                   Every port crossed with every counter from errored to draining  top_drop_reasons (errored to format on every
                                                  above zero (88 bins)                                            port), top_drop_burst (late), top_load_marks
                                                                                                                  (draining), top_copy_race and top_count_faults
                                                                                                                  (duplicate), most traffic tests (busy)
``kay_cover_nacks.nack_kind``                     Busy, all-chunks busy, abort and draining NACK                  top_held_port, top_timeout_abort,
                                                                                                                  top_teardown, most traffic tests
``kay_cover_counters.counter``                    Each port counter 0 to 15 above zero at the end of a test       top_drop_reasons, top_ecc_result_double
                                                                                                                  (ecc_flagged), others
``c_busy_quota``                                  A busy refusal with the group at its quota                      top_many_groups and other traffic tests
``c_busy_no_slot``                                A busy refusal with no free slot                                top_many_groups and other traffic tests
``c_busy_window``                                 A busy refusal beyond the window                                top_drop_reasons
``c_quota_base_exempt``                           A tree group's base chunk allocated beyond its quota            tree_reset_root, tree_reset_leaf,
                                                                                                                  tree_teardown_leaf
``kay_cover_events.event_point.busy_quota``       The quota refusal of the directed step                          top_drop_reasons
``kay_cover_events.event_point.busy_window``      The window refusal of the directed step                         top_drop_reasons
``kay_cover_events.event_point.copy_duplicate``   A repeated copy dropped as duplicate                            top_copy_race
``kay_cover_events.event_point.copy_late``        A repeated copy dropped as late                                 top_copy_race
``kay_cover_events.event_point.lost_tlast``       A merged packet counted once as length                          top_lost_tlast
``kay_cover_events.event_point.abort_resend``     A result of a chunk that was aborted                            top_timeout_abort, top_short_packets
``kay_cover_events.event_point.held_all_chunks``  An all-chunks busy NACK after a held port is released           top_held_port
``kay_cover_events.event_point.held_progress``    Another group completes while a port is held                    top_held_port
``c_load_in_fmt_fp32``                            A LOAD refused for in_fmt FP32                                  control_small, control_small_random_start
``c_load_in_fmt_7``                               A LOAD refused for in_fmt 7                                     control_small, control_small_random_start
``c_load_out_fmt_mx``                             A LOAD refused for out_fmt MX E4M3 or MX E5M2                   control_small, control_small_random_start
``c_load_out_fmt_7``                              A LOAD refused for out_fmt 7                                    control_small, control_small_random_start
================================================  ==============================================================  ==============================================

6.3 Decision rows
-----------------

Each row of the decision table of interface section 5.3 has a point ``c_decide_row_1`` to ``c_decide_row_17``, taken in the tracker's order of precedence, with the tests in the following table.
A result or NACK for a root group has a row of its own ahead of row 2 but no point, because ingress drops such a packet as protocol before it reaches the tracker.

===  ===========================================  =======================================================
Row  Decision                                     Tests
===  ===========================================  =======================================================
1    Group free or loaded again since the lookup  top_drop_reasons
2    Result hits a waiting slot                   tree_reset_root, tree_quota2_errored, tree_reset_leaf
3    Result acknowledged again                    tree_link_held, tree_dropped_ack, tree_result_resending
4    Other result                                 tree_result_unheld, tracker_reduced
5    Parent NACK hits a waiting slot              tree_reset_root, tree_reset_leaf, tree_dropped_ack
6    Other parent NACK                            tree_reset_leaf, tree_reset_root, tree_teardown_leaf
7    Acknowledgement hits a retained slot         tree_reset_root, tree_quota2_errored, tree_reset_leaf
8    Other acknowledgement                        tree_link_held
9    Child contribution hits a retained slot      tree_ecc_retained, tree_link_held
10   Chunk before the base or done                top_drop_burst, top_count_faults
11   Hit on a full slot                           top_copy_race, top_count_faults
12   Duplicate rank                               top_copy_race, top_drop_reasons
13   Count mismatch                               top_count_faults, top_drop_reasons
14   Hit, accepted                                every traffic test
15   Miss while draining                          top_teardown, top_load_marks, top_drop_reasons
16   Busy                                         top_drop_reasons and most traffic tests
17   Allocation                                   every traffic test
===  ===========================================  =======================================================

6.4 Accumulator and formats
---------------------------

The accumulator's forwarding, special sums, memory errors and the output formats are covered by the points in the following table.

==========================================================  ==============================================================  =======================================
Point                                                       Meaning                                                         Tests
==========================================================  ==============================================================  =======================================
``c_forward_spacing_3`` to ``c_forward_spacing_6``          An add forwarded from the youngest write to its row 3, 4, 5 or  top_one_group, top_same_cycle, others
                                                            6 cycles ahead
``c_first_write_spacing_3`` to ``c_first_write_spacing_6``  The same from the row's first write, which adds -0              top_one_group, top_same_cycle, others
``c_add_row_nan_or_opposite_inf``                           Every lane of an add has a NaN operand or infinities of         top_nan_inf_rows
                                                            opposite sign
``c_acc_ecc_single``                                        Corrected accumulator word                                      top_ecc_single
``c_acc_ecc_double``                                        Uncorrectable accumulator word                                  top_ecc_acc_double
``c_result_ecc_single``                                     Corrected result-slice word at egress                           top_ecc_result_single
``c_result_ecc_double``                                     Uncorrectable result-slice word at egress                       top_ecc_result_double
``kay_cover_results.formats``                               Every input format crossed with every output format             top_formats, top_zeros, top_many_groups
``kay_cover_results.formats_policy``                        The same crossed with both saturation policies                  top_formats, top_saturate
``kay_cover_results.saturation``                            Output format crossed with policy and the saturated flag        top_saturate, top_formats
``kay_cover_operators.operator_format``                     A completed chunk of each operator with each input format       top_minmax_formats, top_mixed_operators
``kay_cover_zeros.signed_zeros``                            A held +0 meeting an arriving -0 and the reverse, under         top_minmax_sign
                                                            minimum and maximum, in chunks sent in rank order
``kay_cover_nan.nan_operator``                              A completed chunk with a NaN operand, under each operator       top_nan_inf, top_minmax_formats
``c_fp16_result_33_beats``                                  An fp16 result packet of a header and 32 payload beats          egress_reduced
``c_range_result``                                          A result request with the range flag                            completion_tree, completion_tree_busy
``kay_cover_formats.formats_policy``                        Each 16-bit and MX input format crossed with every output       top_wide_formats, top_mx_formats
                                                            format and both policies
``kay_cover_range.input_operator``                          A result with the range flag for BF16, MX E4M3 and MX E5M2      top_range, top_new_minmax
                                                            inputs under each operator
==========================================================  ==============================================================  =======================================

Overflow sets the saturated flag under both policies in every output format, in fp32 and bf16 through output scales up to +63.
The three operator points were counted in a coverage run limited to the operator tests, top_nan_inf, top_nan_inf_rows and top_registers on commit ``a77140d``, which hit every one of their bins, and the full ``make coverage`` has not been run with them.

6.5 Tree mode
-------------

Messages between engines are sampled by the switch-core model as they leave an engine or the parent-engine model, with the role of the sending engine.
The tree points are listed in the following table.

====================================================  ==============================================================  =========================================
Point                                                 Meaning                                                         Tests
====================================================  ==============================================================  =========================================
``kay_cover_tree_links.sender_role.root``             A message sent by a root                                        tree_pair, tree_reset_root
``kay_cover_tree_links.sender_role.intermediate``     A message sent by an intermediate engine                        tree_chain
``kay_cover_tree_links.sender_role.leaf``             A message sent by a leaf                                        tree_pair, tree_reset_root
``kay_cover_tree_links.link_message.partial``         A partial sent up                                               tree_pair, tree_parent_busy
``kay_cover_tree_links.link_message.result``          A result sent down                                              tree_pair, tree_parent_busy
``kay_cover_tree_links.link_message.replay``          A result sent again to the same child                           tree_ecc_retained, tree_link_held
``kay_cover_tree_links.link_message.ack``             An acknowledgement sent up                                      tree_pair, tree_parent_busy
``kay_cover_tree_links.link_message.parent_busy``     A busy NACK sent down                                           tree_pair, tree_parent_busy
``kay_cover_tree_links.link_message.parent_abort``    An abort NACK sent down                                         tree_reset_leaf, tree_reset_root
``kay_cover_tree_links.link_message.parent_drain``    A draining NACK sent down                                       tree_parent_drain, tree_teardown_root
``kay_cover_tree_events.tree_point.resend``           A partial sent again for the same chunk                         tree_reset_root, tree_reset_leaf,
                                                                                                                      tree_dropped_ack
``kay_cover_tree_events.tree_point.retry_limit``      Partials up to the retry limit under a silent parent, then one  tree_retry_limit
                                                      tree error
``kay_cover_tree_events.tree_point.epoch_in_flight``  A message delivered after its group was loaded with a new       tree_epoch_in_flight
                                                      epoch
``kay_cover_tree_range.range_message.partial``        A partial with the range flag sent up                           tree_range_chain, tree_range_pair
``kay_cover_tree_range.range_message.result``         A result with the range flag sent down                          tree_range_chain, tree_range_parent
``kay_cover_tree_range.range_message.replay``         A result with the range flag sent again to the same child       tree_range_chain
``c_phase_open``                                      A slot allocated                                                every test
``c_phase_waiting``                                   A partial handed off, so the slot waits                         tree_reset_root, tree_reset_leaf,
                                                                                                                      tree_teardown_root
``c_phase_holding``                                   The parent's result accepted                                    tree_reset_root, tree_quota2_errored,
                                                                                                                      tree_reset_leaf
``c_phase_retained``                                  A result handed to the children, so the slot is retained        tree_reset_root, tree_quota2_errored,
                                                                                                                      tree_reset_leaf
``c_parent_busy_applied``                             A busy NACK from the parent applied to a waiting slot           tree_reset_root, tree_reset_leaf,
                                                                                                                      tree_dropped_ack
``c_parent_abort_applied``                            An abort NACK from the parent applied to a waiting slot         tree_reset_leaf, tree_parent_abort_cross,
                                                                                                                      tree_ecc_partial
``c_parent_drain_applied``                            A draining NACK from the parent applied to a waiting slot       tree_teardown_root, tree_teardown_leaf,
                                                                                                                      tree_parent_drain
``c_replay_due``                                      A child's contribution hits the retained slot                   tree_ecc_retained, tree_link_held
``c_range_partial``                                   A partial request with the range flag                           completion_tree, completion_tree_busy
``c_range_replay``                                    A replay request with the range flag                            completion_tree, completion_tree_busy
``c_void_outstanding``                                The parent's result voids a partial that is still at the        completion_tree, completion_tree_busy,
                                                      replicator                                                      tree_held_uplink
``c_void_tree_error``                                 The parent's result voids the partial of a slot whose local     completion_tree, completion_tree_busy
                                                      abort is asked, and the result wins
``c_void_passed``                                     A slot's next request picked while its voided partial waits     completion_tree, completion_tree_busy,
                                                      for its copies                                                  tree_held_uplink
``c_void_alone``                                      The copies of a voided partial reported alone after the slot's  completion_tree, completion_tree_busy
                                                      next request was picked
``c_owed_replay``                                     A replay handed over while a voided partial owes copies         completion_tree, completion_tree_busy
``c_owed_free``                                       A slot's free held back by the copies that its voided partial   completion_tree, completion_tree_busy,
                                                      owes                                                            tree_held_uplink
``c_partial_dropped``                                 A voided partial item dropped at the egress intake              egress_reduced, tree_held_uplink
``c_partial_removed``                                 A queued partial job removed without a packet after its slot    egress_reduced, tree_held_uplink
                                                      was voided
``c_partial_void_error``                              A voided partial's copy with an uncorrectable error, reported   egress_reduced
                                                      without the error
``c_slot_move_owed``                                  A request staged for a slot whose voided partial still owes a   egress_reduced, tree_held_uplink
                                                      copy
``c_slot_pass_taken``                                 A request staged for a slot whose voided partial has every      egress_reduced
                                                      copy taken and is not yet reported
``c_slot_stage_void``                                 A request staged while copies of a voided partial are owed      egress_reduced
                                                      aside
``c_void_taken``                                      A copy owed aside by a voided partial taken                     egress_reduced, tree_held_uplink
``c_first_error_tree``                                A tree error captured as the first error                        tree_dropped_ack, tree_reset_root,
                                                                                                                      tree_teardown_leaf
``c_irq_tree_error``                                  The tree_error interrupt cause raised                           tree_reset_root, tree_reset_leaf,
                                                                                                                      tree_link_held
``c_forced_abort_waiting``                            A forced abort request applied to a waiting slot                tracker_abort_result
``c_forced_abort_holding``                            A forced abort request dropped at a slot holding the parent's   tracker_abort_result
                                                      result
``c_race_tree_same``                                  A local abort due in the cycle in which the tree state sees     completion_tree_race
                                                      the parent's result
``c_race_local_same``                                 The parent's result matched in the cycle in which the slot      completion_tree_race
                                                      asks for its local abort
``c_race_dropped``                                    A forced abort request dropped by the bench's tracker model     completion_tree_race
                                                      after the result
``c_race_abort_first``                                A local abort applied before the parent's result is decided     completion_tree_race
====================================================  ==============================================================  =========================================

6.6 Queues, capture and interrupts
----------------------------------

The egress queues, the replicator's work queues, the first-error capture and the interrupt causes are covered by the points in the following table.

===============================  ==================================================  =========================================
Point                            Meaning                                             Tests
===============================  ==================================================  =========================================
``c_status_behind_held``         A status header held at an egress port              top_status_held (port assertions)
``c_nack_behind_held``           A NACK waiting at a held egress port                top_held_port, top_backpressure_long
``c_egress_job_full``            Four jobs in an egress job queue                    top_backpressure_long, others
``c_egress_copy_peak``           Three copies, the most an egress copy queue holds   top_copy_peak
``c_egress_nack_full``           Eight replies in an egress reply queue              top_backpressure_long, top_faults_random
``c_work_queue_full``            SLOTS - 1 items in one port's work queue            top_work_queue
``c_first_error_drop``           A port's drop captured                              top_drop_reasons, top_first_error
``c_first_error_decision``       A decision captured                                 top_copy_race, top_count_faults
``c_first_error_bank``           A bank's uncorrectable error captured               top_ecc_acc_double
``c_first_error_egress``         An egress port's uncorrectable error captured       top_ecc_result_double
``c_first_error_several_drops``  A capture with drops on several ports in one cycle  top_first_error, top_reset
``c_irq_group_freed``            Group freed                                         top_drop_reasons, top_teardown
``c_irq_cmd_refused``            Command refused                                     top_registers, top_status_held
``c_irq_ecc_corr``               Corrected memory error                              top_ecc_single
``c_irq_ecc_uncorr``             Uncorrectable memory error                          top_ecc_acc_double, top_ecc_result_double
``c_irq_first_error``            First error captured                                top_drop_reasons, others
``c_status``                     A status request from the replicator                top_drop_reasons, top_control_churn
``c_capture_more``               A capture with its more bit set                     top_backpressure_long, others
``c_down_lookup``                A lookup of a packet from the parent or a child     top_drop_reasons, top_drop_burst
``c_lk_back_to_back``            Three lookups in a row                              most tests
``c_lk_held``                    A lookup held by the group table                    top_control_churn
``c_drop_stall``                 A drop held at the statistics                       control
``c_ctl_wait``                   A load or teardown waiting for the tracker          control
``c_write_and_read``             Write and read responses in one cycle               control
``c_record_range``               A completed event with range for the record         control_small, control_small_random_start
``c_status_range``               A status request with the range flag                control_small, control_small_random_start
===============================  ==================================================  =========================================

6.7 Reset
---------

The reset points are sampled by ``top_reset`` at the edge where reset is asserted and at the first edge with ``rst_n`` high, and are listed in the following table.

=============================================  ==========================================================  =========
Point                                          Meaning                                                     Tests
=============================================  ==========================================================  =========
``kay_cover_reset.reset_point.in_traffic``     Reset asserted with a beat valid on a stream port           top_reset
``kay_cover_reset.reset_point.slave_stream``   A packet's first beat taken in the first cycle after reset  top_reset
``kay_cover_reset.reset_point.axi_lite``       A register access taken in the first cycle after reset      top_reset
``kay_cover_reset.reset_point.master_stream``  Every master port ready and idle in the first cycle after   top_reset
                                               reset
=============================================  ==========================================================  =========

No result exists in the first cycle after reset, so a master port cannot carry a transfer then, and its point is the switch-core model's tready with tvalid low.

6.8 Measurement
---------------

The points are counted by ``make coverage`` (section 4.2.5) over every test of its run, and the figures of section 4.3 come from the same run.
Every point of the tables above other than the points of voided partials in section 6.5 was hit in that run.
Five of them were not reached in release 1.0 and are reached by the tests named below, which were first checked in coverage runs limited to those tests.

* ``c_abort_meets_last_member`` was hit by tracker_abort_meets in ``python3 scripts/run_tests.py --coverage -j 2 --build-jobs 2 -t 'tracker*'``.
  The tracker takes an abort request one cycle after the last waiting descriptor of its chunk, three cycles before that descriptor's decision, so the request still waits at the decision only when it is raised three or four cycles after the last member was taken.
  The test drives a timeout's request in place of the completion unit, from four cycles before to six cycles after the last member, and the offsets 3 and 4 hit the point.
  From offset 0 on, the chunk completes and the request is dropped, and at the offsets -4 to -1 the abort was taken first and the chunk completed on the resend.
* ``c_egress_copy_full`` (four copies) cannot be hit, because the copy queue holds at most three copies (microarchitecture section 9.3).
  The checker asserts that bound in every top-level test (``a_copy_below_depth``), and the point is restated as ``c_egress_copy_peak`` (three copies), which top_copy_peak hit 179 times in ``python3 scripts/run_tests.py --coverage -j 2 --build-jobs 2 -t top_copy_peak``.
* ``c_decide_row_4`` was hit once by tree_result_unheld, and ``kay_cover_tree_events.tree_point.epoch_in_flight`` twice by tree_epoch_in_flight, in ``python3 scripts/run_tests.py --coverage -j 2 --build-jobs 2 -t tree_result_unheld,tree_epoch_in_flight`` on commit ``35c657c``.
  The tracker's cover module is now bound in the tracker unit test as well, and tracker_reduced also hit ``c_decide_row_4`` 31 times in the first of these runs.
* ``c_work_queue_full`` (SLOTS - 1 items in a port's work queue) was hit 1,850 times by top_work_queue in ``python3 scripts/run_tests.py --coverage -j 2 --build-jobs 2 -t top_work_queue``.
  While the work register holds a slot, the fetch register takes the next within PORTS cycles, so a queue behind them stops at SLOTS - 2.
  It reaches SLOTS - 1 when the work register holds a group item instead.
  The test holds port 0 until its egress has taken four results, then allocates every slot without port 0's member and has that member send nine contributions to further chunks.
  The first eight are refused with busy NACKs that take the port's credits, and the ninth marks the group, so an all-chunks busy NACK enters the work register.
  The member then completes every slot, the first completed slot goes to the fetch register and the other SLOTS - 1 wait in the queue.
  After the release the test checks that the all-chunks busy NACK leaves after the four earlier results.

The points of voided partials were hit by the tests named, which stay in the coverage run, in ``python3 scripts/run_tests.py --coverage -j 2 --build-jobs 2 -t completion_tree,egress_reduced,tree_held_uplink`` on commit ``38a01d4``.
``dv/coverage/cover_waivers.txt`` waives only the 64-member bins of ``kay_cover_owner`` (section 10.4).

6.9 Contribution formats and the range flag
-------------------------------------------

The 16-bit and MX formats, the block scales and the range flag are covered by the points in the following table, besides the covergroups of section 6.4 and the tree points of section 6.5.
The tests named are those whose runs were seen to hit the point.

=========================================================  ==============================================================  ========================
Point                                                      Meaning                                                         Tests
=========================================================  ==============================================================  ========================
``c_mx_keep_drop``                                         An MX packet dropped for a scale byte without ``tkeep`` alone   ingress
``c_side_scales``, ``c_side_scales_row_15``                Non-zero block scales written to the side column, and for the   ingress
                                                           sixteenth row
``c_wide_last_beat_ragged``, ``c_wide_beat_33``            A 16-bit last beat with part of ``tkeep`` set, and the 32nd     ingress
                                                           payload beat of a 16-bit packet stored
``c_ingress_range_partial``, ``c_ingress_range_result``    A record with the range flag of a child's partial and of a      ingress
                                                           parent's result
``c_lane_side_e4m3`` to ``c_lane_side_fp32``               A row and its side word read in each of the seven formats       bank_sched_ports2
``c_lane_half_row_low``, ``c_lane_half_row_high``          A 16-bit row in each half of a group of four beats              bank_sched_ports2
``c_lane_format_change``                                   Rows of different formats chosen in consecutive cycles          bank_sched_ports2
``c_lane_range_upcast``, ``c_lane_range_record``           An op with the range flag from the upcast and from the record   bank_sched_ports2
``c_upcast_clamp``, ``c_upcast_flush``                     An element clamped and an element flushed by the range rule     bank_sched_ports2
``c_upcast_scale_nan``                                     A block made NaN by the E8M0 scale 255                          bank_sched_ports2
``c_acc_clamp``, ``c_acc_flush_range``                     A finite sum clamped, and a non-zero sum flushed, with range    acc_bank_small
``c_range_final_op``, ``c_range_final_from_row``           A final op reporting range, and one whose range comes only      acc_bank_small
                                                           from an older op of its row
``c_range_result_write``                                   A result-write op reporting range                               acc_bank_small
``c_saturated_fp16``                                       A final op saturating against the FP16 threshold                acc_bank_small
``c_fp16_overflow_clamp``, ``c_fp16_overflow_none``        FP16 overflow in the downcast under each policy                 downcast
``c_range_result``, ``c_range_replay``                     Result and replay requests with the range flag                  completion_tree
``c_range_partial``                                        A partial request with the range flag                           completion_tree
``c_record_range``, ``c_status_range``                     GROUP_REC range set, and a status packet with the range flag    control_small
``c_load_in_fmt_fp32``, ``c_load_in_fmt_7``                LOAD refused for the input formats FP32 and 7                   control_small
``c_load_out_fmt_mx``, ``c_load_out_fmt_7``                LOAD refused for an MX output format and for 7                  control_small
``c_fp16_result_33_beats``                                 An fp16 result packet of a header and 32 payload beats          egress_reduced
=========================================================  ==============================================================  ========================

7. Results
==========

Every test of ``make test`` passed in the CI command's run on a clean clone of the landed commit, and the README gives the counts.
The targets, measured with ``make test-long`` on commit ``459bda9`` (14 min 6 s with 2 jobs on an 8-core machine that other runs shared), are listed in the following table.
The whole list was run again for release 1.4 on commit ``7a04512``, with 3 jobs on six cores while the CI command and the layout ran on the others, and gave every figure of the table, and the figures of every member corrupting, of exact groups at skew 800 and of the soak below it, unchanged to the packet and the cycle; the runs outside the list and the queue fills were not taken again.
Every result leaves three cycles later than in release 1.2 because of the conversion stages (interface section 11).

=================  =========================================================================  ======  ===
Target             Measured                                                                   Limit   Met
=================  =========================================================================  ======  ===
Throughput         9,397 of 9,403 offered packets accepted in 20,365 cycles (99.94%)          >= 97%  yes
Throughput,        9,402 of 9,406 offered packets accepted in 20,363 cycles (99.96%)          >= 97%  yes
maximum groups
Latency            45 cycles for a lone final contribution, 64 with all members in one cycle  <= 64   yes
Latency,           45 cycles for a lone final contribution, 64 with all members in one cycle  <= 64   yes
minimum groups
Throughput,        9,370 of 9,407 offered packets accepted in 20,360 cycles (99.61%)          >= 97%  yes
MX E4M3
Throughput,        4,847 of 4,847 offered packets accepted in 20,380 cycles (100.00%)         >= 97%  yes
BF16
Latency, each      45 cycles for a lone final contribution, 64 with all members in one        <= 64   yes
input format       cycle, for each of the six input formats under each of the three
and operator       operators
Throughput,        9,403 of 9,412 offered packets accepted in 20,364 cycles (99.90%), member  >= 97%  yes
exact E5M2         skew up to 400 cycles
Latency,           45 cycles for a lone final contribution, 64 with all members in one cycle  <= 64   yes
exact E5M2
Robustness         1.88% of offered packets corrupted; clean groups 258 chunks against 254    >= 95%  yes
                   fault-free (101.6%); faulty groups 33 of 88 (37.5%)
=================  =========================================================================  ======  ===

The latency with all members in one cycle is now equal to its limit.
With every member corrupting 2% of its packets (2.02% of offered packets in the window), 278 of 343 chunks completed (81.0%), a figure with no limit.
The throughput of exact E5M2 groups at member skew up to 800 cycles, reported without a limit, is 416 of 9,407 offered packets (4.42%).
An exact chunk takes a pair of slots, so the 32 groups share 32 chunks in flight, and members that start up to 800 cycles apart hold them while the others are refused and resend.
Two runs outside the list on the same commit show the cause.
E4M3 groups with the same 32 chunks in flight (SLOTS 32, quota 2) at skew 800 gave the same 4.42%, and exact groups at skew 600 gave 8,525 of 9,408 (90.61%).
The soak passed with 2,440 results, none wrong.
The highest fill of the egress queues, read from their level signals out of reset in the same run, was 64 of 128 beats of the result queue and 1 of 8 reply entries in the throughput run, 64 beats and 2 entries with every member corrupting 2%, and 96 beats and 8 entries in the soak, whose held ports fill the reply queue by design.

The reduce-scatter and all-gather targets, measured with ``make test-long`` on commit ``7214026``, which holds the collective RTL, are listed in the following table.
The run of the whole list on commit ``7a04512`` gave the same figures.

=================  =========================================================================  ======  ===
Target             Measured                                                                   Limit   Met
=================  =========================================================================  ======  ===
Throughput,        9,374 of 9,401 offered packets accepted in 20,364 cycles (99.71%)          >= 97%  yes
reduce-scatter
All-gather         157,828 of 158,168 result beats delivered in 20,064 cycles (99.79%), with  >= 97%  yes
                   1,163 of 1,163 offered contributions accepted
Latency,           45 cycles for a lone final contribution to the owner's port                <= 64   yes
reduce-scatter
Latency,           45 cycles to every member's port                                           <= 64   yes
all-gather
=================  =========================================================================  ======  ===

The all-gather figures reported without a limit were taken in the same runs.
With random gaps at the same mean rate, 151,665 of 153,000 result beats were delivered (99.13%), and 1,125 of 2,172 offered contributions were accepted, the others refused busy.
With every member sending back to back, 155,402 of 157,216 result beats were delivered (98.85%), and 1,156 of 5,577 offered contributions were accepted, which keeps the egress ports 97.9% busy.
With 2% of packets corrupted (58 of 3,453 offered packets, 1.68%), 148,013 of 149,600 result beats were delivered (98.94%) and 1,100 of the offered contributions were accepted, 2,295 refused busy.
The 40 contributions dropped as errored, length or keep were each answered with an abort NACK, no result was wrong, and every chunk reached every member.
The result queues peaked at 64 of 128 beats in every all-gather run.

8. Open cases
=============

No case is open.
``tree_exact_format_mismatch`` first failed on its first-error check at leaf B, which held the leaf's own group (4) where the test expected the root's group 7 from the header.
Every release captures the engine's own group for a packet from the parent dropped at ingress, and the header's group for one dropped by the tracker (``tree_result_unheld``).
Section 9.6 of the interface specification now states both cases, the test expects the leaf's own group, and the difference is listed in the known issues (KI-25).
The tree tests that failed while tree mode was brought up, and the change that fixed each, are in the review table (TCE-1, and the retained-result flag of TR-4).

9. Tree-mode tests
==================

The tree testbench (``dv/tree/``) joins two to four ``kay_inr`` instances at PORTS 2 or 4, LANES 32, SLOTS 8 and MAX_MEMBERS 8 through a switch-core model that routes each engine's parent port and applies backpressure, with member models on every engine and a host model per engine.
Expected sums come from ``dv/tree/tree_gen.py`` (NumPy and ml_dtypes); E4M3 tree sums are exact, so results are bit-identical to the flat sum.
The generator also gives each tree an operator, and each engine its own where a test needs another.
It computes minima and maxima on fp32 words with the table of interface section 6.5, because NumPy's minimum and maximum do not order -0 below +0 and keep a NaN's own bits.
NaN operands give 0x7FC00000, fp32 subnormal operands are read as zero of their sign, and the result is one of the operands, so partials and results are compared bit for bit as for sums.
The generator checks its minimum and maximum against a table of fixed operand pairs before it writes any file.
The extremes scenario, with E5M2 inputs, gives every chunk a row of special columns (zeros of both signs with each contributor holding the odd one, NaN, infinities of either sign and both, NaN with infinity, and a zero against values of one sign), a row of positive values under minimum or negative values under maximum, so that a held value of zero would show, and a random row.
The host model writes the operator into CFG2 for every group it loads, members send it in every contribution, and the switch-core model checks the reduce field of every packet that an engine sends against the operator of the engine's group.

The generator also takes BF16, FP16, MX E4M3 and MX E5M2 inputs, each engine in its own format where a test asks, input and output scales, and FP32, BF16 and FP16 results.
It upcasts every element exactly in Python fractions, with the block scale of an MX element and the range rule of interface section 6.1.
A sum whose operands are multiples of their smallest power-of-two quantum q, and whose magnitudes add up to less than 2^24 q, is exact in every order and is given as one fp32 word.
Any other sum is given as the lowest and highest fp32 word within gamma(n - 1) = (n - 1) u / (1 - (n - 1) u) times the sum of the magnitudes around the exact sum, with u = 2^-24 and n the contributions at and below the engine, which is the bound of interface section 6.2 taken over the whole tree.
Member codes are the conversions of both ends of that range, through ``dv/gen/kay_gen.py`` for fp8, BF16 and FP32 and through a NumPy float16 cast after clamping for FP16, and the saturated flag is checked only where both ends agree.
A range event puts a clamped or flushed element and its negative into one member's contribution and zeros into every other contribution at those two elements, so that their sums stay exact.
The events are BF16 0x7F7F with in_scale +1, BF16 0x0001, MX E4M3 448 and MX E5M2 57344 with scale 254, and MX E4M3 and E5M2 1.0 with scale 0.
The generator refuses data whose range flag would depend on the arrival order, so every partial, result and record has one expected range flag.
Because every copy of a chunk carries the root's one sum, the testbench also requires every result to a child and every member's codes of a chunk to repeat the first copy within an epoch.

An exact tree (``--exact``) loads every engine with the exact flag and E5M2 input, with one input scale unless a test gives an engine its own.
The generator computes its sums level by level, as interface section 5.8 describes.
Each engine's member elements and its children's partials are placed on the engine's grid as integer counts and summed exactly, and the sum is rounded once, to nearest even in fp32 for a partial and into the output format for the root's result.
The generator rounds fractions itself from the definitions of the formats, and before it writes any file it checks that rounding against the ml_dtypes and NumPy casts of float64 values, including ties, and against fixed cases.
The root's fp32 result is rounded to odd unless the output is FP32, and the generator stops unless the downcast of that word gives the exact sum's own rounding in every element, because every child converts the same word.
Each chunk holds designed columns at the leaf, the engine above it and the root, listed below, and random values elsewhere:

* sums that tie in the output format, below and above an even value,
* sums one grid unit either side of a tie that only rounding to odd keeps apart,
* fp32 ties of the partials at each level, one of which decides a tie of the output format at the root,
* NaN and infinities of either sign at each level, and infinities of both signs,
* zero sums from -0 at every member and from opposite values, and the smallest value at every member,
* the largest value of either sign at every member, in odd chunks only, so that only those overflow the narrow formats.

The grid scenario gives child engines other input scales than their parents.
Its chunks are clean, off the parent's grid with ties of that grid, clean again, and clamped, where an engine 40 binary orders coarser than its parent sends its largest values.
The range flag therefore rides some chunks and not others.
The switch-core model checks the reduce field with the exact flag and the out_fmt field of every packet that an engine sends, which holds the group's output format in results and partials and zero in other packets.

Every test checks results bit for bit where the generator gives one value and within its range elsewhere, the fp32 partials and results on every link with their range flags, the epoch, one result per member and chunk, the counters of interface section 9.4, and that every chunk ends.
The tests of ``dv/tree/tree.list``, and the two tree measurements of ``dv/tb/long.lst`` that ``make test-long`` runs, are listed in the following table.

===============================  ===========================================================================================
Test                             Checks
===============================  ===========================================================================================
tree_flat_root                   One root with no children, as a flat group
tree_pair                        Two leaves and a root, whole job, with a root quota of one so that busy NACKs make leaves resend
tree_chain                       Root, intermediate and leaf at PORTS 4
tree_leaf_saturation             Partials skip the saturation check, and each engine flags overflow of its own conversion
tree_parent_abort_cross          The root times out after leaf A's partial while B's is held, both resend, each is added once
tree_errored_result              The root's result to one leaf arrives with tuser; the leaf resends and the root replays
tree_parent_timeout              Leaf and root timeouts 2,000, round trip 200, parent timeout 2,300, skewed leaves
tree_dropped_ack                 A lost acknowledgement, recovered by the acknowledgement timer and a second acknowledgement
tree_teardown_leaf               Teardown of a leaf group with partials in flight, then a reload and a new job with the next epoch
tree_teardown_root               Teardown of the root group with partials in flight, then a reload and a new job
tree_quota2_errored              Quota 2 everywhere with errored packets on one leaf
tree_link_held                   One child's link held while the others go on
tree_ecc_retained                The root's result to leaf A is lost and its retained copy takes a double-bit error; the replay carries the flag
tree_reset_leaf                  Reset of a leaf in mid-traffic, a packet and a register read in the first cycle after it
tree_reset_root                  Reset of the root in mid-traffic
tree_parent_busy                 Parent-engine model: busy NACKs, resends after the retry delay
tree_result_resending            The parent model answers the first partial of chunk 0 with an abort NACK and sends the result
                                 two cycles later, so that it meets the leaf's resend. The parent receives two partials of the
                                 chunk, or one when the result is accepted before the resend's header has started, because
                                 such a partial is not sent.
tree_parent_drain                A draining NACK from the parent aborts the chunk locally
tree_retry_limit                 The retry limit aborts the chunk locally and counts a tree error
tree_parent_errored              An errored result from the parent model
tree_ecc_partial                 A double-bit error in a waiting partial found by the resend aborts the chunk locally
tree_min_chain                   Root, intermediate and leaf reducing by minimum over the extremes scenario, E5M2 in and out
tree_max_chain                   The same by maximum with E4M3 output, so infinities become NaN and large maxima saturate; every engine
                                 counts and records the same saturated chunks
tree_reduce_mismatch             Leaf B loaded for maximum under a root and leaf A loaded for minimum, members sending each chunk once.
                                 Each of B's partials is dropped at the root as format and counted on its port and under the root
                                 group, and is the root's first error. Each of B's chunks sends retries + 1 partials and ends as a
                                 local abort with a tree error, and B's members get one abort NACK per chunk. The root counts no
                                 format drop on the other port, accepts every contribution of its member on B's port, and no
                                 result reaches a member or a child.
tree_result_unheld               A result from the parent model for a chunk that the leaf aborted locally and holds no slot for
                                 (decision row 4). It is dropped as protocol, counted on the parent port and captured as outcome 4,
                                 and is not acknowledged. The members' resend then completes the chunk.
tree_epoch_in_flight             A partial of leaf A and a result to leaf B are held in the switch while the tree is torn down and
                                 loaded with the next epoch, and are delivered during the next job, which uses the same chunk
                                 numbers with other data. Each is dropped as unknown group and counted once, and the new job's
                                 results are exact (TR-2 of the design review).
tree_range_chain                 Root and intermediate in BF16 over a leaf in MX E4M3, with FP16 results. The leaf clamps in chunk 0
                                 and flushes in chunk 2, and the range flag rides each partial up and each result down to every
                                 member. The root's first result of chunk 0 to the intermediate is lost, and the intermediate's
                                 parent timeout of 2,500 cycles, below the root's TIMEOUT of 8,000, makes it resend its partial, so
                                 the root's replay carries the flag. Every engine's GROUP_REC and every status packet after
                                 teardown hold range and saturated, and the next LOAD clears GROUP_REC.
tree_range_pair                  Leaf A in BF16, leaf B and the root in FP16, with FP16 results and sums that round. A BF16
                                 subnormal flushed at leaf A in chunk 2 sets the flag at leaf B's members too. Records and status
                                 packets are checked as in tree_range_chain.
tree_range_parent                Parent-engine model over one MX E5M2 leaf with FP32 results. Chunk 0 clamps at the leaf, so its
                                 partial carries range and the result returns it. Chunk 1 flushes in the sibling's data, so only
                                 the parent's result carries range, and the leaf passes it to its members and its record.
tree_range_flat                  A flat BF16 group with in_scale +1 and BF16 results, whose chunk 0 clamps and chunk 1 flushes.
                                 GROUP_REC and the status packets hold range. After the next LOAD the record is clear, stays clear
                                 through the clean chunk 2, and the status packets carry no range.
tree_exact_chain                 Root, intermediate and leaf of an exact tree, with one job for each output format (E4M3 at
                                 out_scale -1, E5M2, FP32, BF16 and FP16), each run twice with new member skews and link delays so
                                 that arrival orders differ. Partials, results and member codes match the level-by-level reference
                                 bit for bit in both runs, and every engine counts the same completed and saturated chunks (ER-3).
tree_exact_format_mismatch       Leaf B loaded with E5M2 output under a root and leaf A with FP16 output. Every result and replay
                                 to leaf B is dropped as format, counted on its parent port and under its group, and is its first
                                 error. Leaf B sends retries + 1 partials per chunk and ends each as a local abort with a tree error
                                 and one abort NACK to each member. The root and leaf A complete every chunk, and the root counts a
                                 tree error for each at its retry limit. The next job loads leaf B with FP16 output, and the whole
                                 tree completes bit for bit (ER-2).
tree_exact_scale                 The steps of tree_range_pair on an exact pair with BF16 results, whose leaf A has in_scale -1 and
                                 leaf B in_scale +40 under a root at 0. Chunk 1 puts leaf A's partials off the root's grid, with
                                 ties of the grid, and in chunk 3 the root clamps leaf B's partials. The range flag of those chunks
                                 reaches every member, GROUP_REC and the status packets, and chunks 0 and 2 carry none.
tree_exact_leaf_results          One exact leaf under the parent model, with E5M2 results at out_scale -4. For 48 chunks the
                                 parent's result of one chunk is sent from 24 cycles before to 23 cycles after the last member's
                                 contribution to the next, one offset per chunk, so that result writes meet the leaf's own
                                 completions (ER-1). The other 11 chunks are then sent at once, with the parent answering after 5
                                 cycles. Every result is checked, every chunk is acknowledged once, and the group becomes free
                                 after its teardown.
tree_held_uplink                 Parent-engine model over leaf group 51 at PORTS 2, whose parent port's egress is held for 3,000 cycles once the partials of four 512-element E4M3 chunks have left, so that parent timeouts of 400 cycles fall in the hold, while the parent's fp32 results of chunks 3 to 0 arrive on the open ingress. Every partial carries the leaf's own sum, every result reaches both members during the hold in completion order within 64 cycles of its decision at the completion unit, one acknowledgement per chunk leaves once the port opens, and no other counter moves.
tree_held_uplink_default         The same at the default build (8, 128, 64, 64), with the parent on port 7 and the members on ports 0 and 1
tree_held_uplink_no_resend       The same at PORTS 2 with PTIMEOUT.timeout 100,000, so that no resend waits during the hold
tree_cross_timeout               Parent-engine model over leaf group 53 at PORTS 2 (PTIMEOUT.timeout 180, one retry), one chunk in flight. A first chunk without a result finds where the abort NACKs of the retry limit leave; each later chunk then takes the parent's result at one offset from the resend, swept from 200 cycles before that point to 20 after, one cycle apart near it, the reported offset of 161 cycles included. Every chunk must end in one of two ways: the result accepted, one acknowledgement, the result to both members and no abort NACK; or the abort first, the result dropped as protocol without an acknowledgement, abort NACKs to both members, and their next attempt completed by the result that the test replays as the parent. Both ways must occur, and the counters, GROUP_REC, GROUP_DONE, GROUP_ABRT, ERR_INFO and INT_STATUS are checked after each chunk
tree_cross_abort_nack            The same with the leaf's local abort made by an abort NACK at the retry limit, the offsets counted from the NACK
tree_cross_busy_nack             The same with a busy NACK at the retry limit
tree_cross_drain                 The same with a draining NACK
tree_cross_ecc                   The same with an uncorrectable error planted in the result buffer, so that the resend's copy finds it and the chunk is aborted locally, and the ECC counters checked after each chunk
tree_cross_bound                 The same at PORTS 4 with the second parent port enabled and a silent parent, so that the time bound aborts the chunk, with the toggle count checked
tree_cross_link_timeout          The same at PORTS 4 with the second parent port enabled, an abort NACK to the first partial and the parent timeouts on both links reaching the retry limit
tree_cross_timeout_default       tree_cross_timeout at the default build (8, 128, 64, 64), with the parent on port 7 and the members on ports 0 and 1
tree_cross_ecc_default           tree_cross_ecc at the default build
tree_cross_bound_default         tree_cross_bound at PORTS 8, LANES 128, SLOTS 64 and MAX_MEMBERS 64
tree_cross_link_timeout_default  tree_cross_link_timeout at PORTS 8, LANES 128, SLOTS 64 and MAX_MEMBERS 64
tree_perf_load                   Two leaves and a root with every chunk sent at once: partial rate and occupancy of each parent link, result latency at every member (9.1)
tree_perf_paced                  The same with chunks 2,000 cycles apart, for the result latency without queueing (9.1)
===============================  ===========================================================================================

9.1 Tree figures
----------------

Both measurements use the pair topology at PORTS 2, LANES 32, SLOTS 8 and MAX_MEMBERS 8.
Each leaf has two members on port 0 and its parent link on port 1, and the root has one member on each port.
Chunks hold 512 E4M3 elements, so a contribution is 17 beats and a partial or a result to a child is 65 beats.
Every group has quota 8, the switch model delays each packet between engines by 20 cycles, every egress port is always ready, and all members start in the same cycle.
The figures are read from port traffic in the testbench.
The rate window of a leaf runs from the header of its first partial to the last beat of its last partial on the parent port, and the occupancy counts every beat on that port within the window, acknowledgements included.
The latency of a chunk runs from the last beat of the last member contribution taken at either leaf to the first beat of the result leaving the engine port of each member.
The requirements set no limit for either figure, so a run passes when every partial and result is right and every chunk completes.

The figures measured with ``make test-long`` on commit ``c4c9f1e`` are listed in the following table, and are the same as on commit ``d543297`` of release 1.1.
The host model now writes CFG2 in every LOAD, so the groups start a few cycles later than in release 1.0, and the busy NACKs of the loaded run moved with them (release 1.0 gave 46 and 41 partials after 22 and 18 NACKs, and 60.8% and 52.1% occupancy).

=================================  ===================================  ===================================
Figure                             tree_perf_load (24 chunks at once)   tree_perf_paced (12 chunks, 2,000
                                                                        cycles apart)
=================================  ===================================  ===================================
Partials sent, leaf 1 and leaf 2   66 and 55, after 45 and 34 busy      12 and 12, no NACK
                                   NACKs from the root
Rate window, leaf 1 and leaf 2     6,919 and 6,925 cycles               22,074 cycles each
Partials per 1,000 cycles          9.54 and 7.94                        0.54 each
Partial beats per 1,000 cycles     620.0 and 516.2                      35.3 each
Parent link occupancy              62.2% and 51.9%                      3.6% each
Latency, leaf members              462 to 1,303 cycles, mean 754 to     463 and 489 cycles at leaf 1,
                                   782 per member                       464 and 491 at leaf 2, every chunk
Latency, root members              244 to 1,055 cycles, mean 538        245 cycles, every chunk
=================================  ===================================  ===================================

Under load, the partials sent include resends after busy NACKs, which the root sends while its slots are in use, so the chunks themselves cross the parent links at 3.5 per 1,000 cycles at each leaf.
The two members on a leaf port receive their results one after the other, rank 1 about 26 cycles after rank 0.

10. Reduce-scatter and all-gather
=================================

The collective of a group is loaded by the host model in CFG2 bits 9:8, and every contribution carries it in header bits 79:78.
The scoreboard checks the coll field of every packet the engine sends (results, NACKs and status packets) against the loaded collective, and bits 127:80 against zero.
The model judges a contribution whose coll field differs from its group's as format, and an all-gather contribution from a rank that does not own the chunk as rank, ahead of the format check.
The owner of chunk c is rank c mod N on the 16-bit chunk number, in the model, the scenario and the generator alike, and the tests, the generator and the host load only groups of ranks 0 to N - 1 with these collectives.
The tests are in ``dv/tb/kay_tb_tests_coll.svh`` and ``dv/tb/collectives.list``.

10.1 Members and delivery
-------------------------

In a reduce-scatter group every member sends every chunk, as in allreduce.
In an all-gather group a member plans every chunk but sends only the chunks it owns, and waits for the result of the others.
A member resends after an abort NACK as in allreduce, so the abort NACK that answers a faulted all-gather contribution makes the owner send the chunk again.

A reduce-scatter result reaches the owner alone, so the other members learn of it from the testbench.
When the owner's result is seen, the scoreboard marks the chunk finished at every other member of the group, which cancels their queued resends, and a member that never sees its chunk finished holds the test's end as in allreduce.
The model checks each packet's destination against the following table when it appears, and fails the test at once on any other.

==============  ===========================  ========================  ===========================================
Collective      Result                       Abort NACK                At the end of the test
==============  ===========================  ========================  ===========================================
Reduce-scatter  The owner only, once         Every member, each the    A chunk with a result has exactly one, and
                                             same number of times      every member sent a copy before it
All-gather      Every member, once each      The owner only, each      A chunk with a result has one per member,
                                             answering one faulted     and the owner sent a copy before the first
                                             contribution of its port
==============  ===========================  ========================  ===========================================

An all-gather contribution dropped as errored, length or keep, without tuser on its header beat and with a header that passes the protocol, group, rank and format checks, is recorded as a fault answer due on its port.
Each abort NACK of an all-gather chunk must match the oldest such record of its port with the same group, chunk and rank.
At the end, a record left without its abort NACK must be followed by an all-chunks busy NACK of its group on its port, which stands in for an answer without a NACK credit, and a port may show all-chunks busy NACKs without a busy refusal only while such a record is open.
A record whose group was changing state at its lookup may go unanswered.

The counter checks of section 2 count the contributors of a chunk, not its result packets, when its first result appears.
These are every member for allreduce and reduce-scatter, and the owner alone for all-gather, so the accepted counters of a port and of a group stay within the same bounds as before.

10.2 Expected values
--------------------

A reduce-scatter chunk is generated and expected exactly as an allreduce chunk, in every format and operator and for exact groups.
An all-gather entry holds a row for every member, generated member by member, because the owner of a chunk depends on its number.
Each row is expected on its own at key entry x N + member, with its saturated and range flags, and the scoreboard reads the key of the chunk's owner.
The expected value is the row's upcast of interface section 6.1, taken through the one-member sum of section 6.2 and the downcast of sections 6.3 and 6.4 by the generator's own code, so it is one word and is compared bit for bit.

The round-trip groups load the same input and output format with an output scale of minus the input scale.
Their rows hold every fp8 code, or for FP16 and BF16 the zeros, infinities, NaN codes of both signs and several payloads, the subnormal and normal edges and the codes beside 2^-126 and 2^128 after the input scale, among random codes.
Before it writes any file, the generator checks each returned element against the round-trip table of interface section 5.9, with the NaN of the format taken from section 6.3 and a clamped BF16 element taken as an ml_dtypes cast of fp32's largest value times 2^out_scale, and checks that the range flag is set exactly when an element was flushed or clamped.

The generator's ``--collectives`` option makes the groups of any scenario reduce-scatter, all-gather or every third one of each (mixed), and renumbers their ranks from 0 with the same ports.
A group that would be an all-gather group with another operator than sum, or exact, is made a reduce-scatter group instead.

10.3 Tests
----------

The tests of ``dv/tb/collectives.list`` are listed in the following table.
The reduced build is PORTS 2, LANES 32, SLOTS 8 and MAX_MEMBERS 8.

=====================  ============  ================================================================================
Test                   Build         Checks
=====================  ============  ================================================================================
top_scatter_formats    Reduced       Reduce-scatter with every input and output format and both policies, at scales
                                     where elements and sums overflow, with random, overflowing, special and zero data
top_gather_formats     Reduced       The same for all-gather, each result bit for bit with its flags
top_scatter_operators  Reduced       Reduce-scatter minimum and maximum of every input format, and exact E5M2 groups
                                     of every output format with ties and the largest values
top_gather_round_trip  Reduced       The all-gather round trip of E4M3, E5M2, FP16 and BF16, BF16 at input scales
                                     that put both fp32 range edges inside the format
top_coll_default       Default       Each input format once per collective, two chunks per group
top_coll_owner         8 ports       Non-owner all-gather copies dropped as rank on their ports and in the group's
                                     fault counter; reduce-scatter results to the owner on each port; a chunk beyond
                                     the window refused busy and a copy of a finished chunk dropped as late in each
                                     collective; groups of one, two and three members of both
top_coll_wrap          8 ports       Both collectives with three and eight members over the wrap from 65,535 to 0
top_coll_wide          Default       Both collectives with all 64 ranks, 16 chunks
top_coll_refusals      Reduced       LOAD refused for collective 3, a reduce-scatter leaf, an all-gather root with a
                                     child, ranks other than 0 to N - 1, an all-gather maximum and an exact all-gather
                                     group, each beside the same context that must be taken
top_coll_mismatch      8 ports       Copies with another coll code and another entry's data, counted as format per
                                     port and per group, in allreduce, reduce-scatter and all-gather groups
=====================  ============  ================================================================================

10.4 Cover points
-----------------

The collective cover points are covergroups of ``dv/tb/kay_tb_cover.svh``, listed in the following table.

==============================================  ==============================================================  ======================================
Point                                           Meaning                                                         Tests
==============================================  ==============================================================  ======================================
``kay_cover_collectives.outcome``               Reduce-scatter result, abort, busy, late and rank drop;         top_coll_owner, top_coll_mismatch and
                                                all-gather result, busy, late, rank drop, fault answer, and     the fault tests
                                                an all-chunks busy NACK while a fault answer is due
``kay_cover_owner.collective_members``          A completed chunk of each collective with 1, 2, 3 and 64        top_coll_owner, top_coll_wide
                                                members
``kay_cover_wrap.collective_members``           Chunk 0 completed after chunk 65,535 in each collective with    top_coll_wrap
                                                3 and 8 members
``kay_cover_scatter_ports.scatter_port``        A reduce-scatter result on each port                            top_coll_owner
``kay_cover_refusals.refusal_point``            Each LOAD refusal of interface section 9.2 for the collectives  top_coll_refusals
``kay_cover_mismatch.mismatch_collective``      A format drop for the coll field in a group of each collective  top_coll_mismatch
==============================================  ==============================================================  ======================================

The 64-member bins of ``kay_cover_owner`` are reached only by ``top_coll_wide`` at the default build, whose model the coverage run leaves out, so they are waived in ``dv/coverage/cover_waivers.txt`` with that reason.

10.5 Faults, aborts and teardown
--------------------------------

The fault, memory-error and teardown tests of the collectives are in ``dv/tb/kay_tb_tests_coll_faults.svh`` and ``dv/tb/coll_faults.list``, and are listed in the following table.

=================  ============  ================================================================================
Test               Build         Checks
=================  ============  ================================================================================
top_gather_faults  Reduced       The owner's first send of an all-gather chunk with tuser on each beat, one
                                 payload beat short or extra, count 0 or above 16 x LANES, or a header, middle or
                                 tail keep fault, on a chunk owned on each port; one abort NACK to the owner for
                                 each, none for tuser on the header beat, and the chunk completing once from the
                                 owner's resend; the port's drop and abort_sent counters and the group's fault,
                                 accepted, completed and aborted counters at each step; faults whose header fails
                                 a later check counted without an answer; an answered fault holding no slot of a
                                 quota-1 group; twelve faults behind port 0's held egress
top_scatter_abort  8 ports       One member of every other chunk of three reduce-scatter groups held past the
                                 1,500-cycle timeout, the owner in half of them; each abort NACK to every member,
                                 and one result, to the owner, after the last abort
top_coll_ecc       8 ports       Double-bit flips in the accumulator and the result of all-gather chunks and of
                                 reduce-scatter chunks
top_coll_teardown  8 ports       One group of each collective torn down with chunks open, loaded again past the
                                 last job's chunks, with stale copies of that job after the load; then a reset with
                                 chunks of every collective in flight and a full run
top_coll_mixed     8 ports       Allreduce, reduce-scatter and all-gather groups of the six input formats, skew up
                                 to 400 cycles, open, random and long-hold egress by port, ingress gaps, 2% of
                                 packets corrupted, timeout 1,500
=================  ============  ================================================================================

The all-gather fault steps run one chunk at a time, in chunk order so that the window's base follows them.
A fault with tuser on the header beat gets no answer, so its owner sends the chunk again 400 cycles after its last send, and the step checks that no abort NACK left.
The faults that must go unanswered because their header fails a later check are tuser from a member that does not own the chunk, a tail keep fault with the other format, a short packet with another coll code and tuser in a group that is not loaded.
The quota step uses a one-slot all-gather group.
The owner of the first chunk sends it with tuser on its last beat and holds its resend for 1,500 cycles, and the other member's chunk must then be taken without a busy refusal and complete before that resend.

In the held-port step, port 0's egress is held while the owners on port 0 send twelve faulted contributions to twelve chunks.
Ingress port 0 must not stall for more than 64 cycles, and the port's errored counter and the group's fault counter must count all twelve during the hold.
After the release, port 0's abort_sent counter must rise by exactly eight, one for each NACK credit, and the four faults left without a credit must bring whole rounds of all-chunks busy NACKs to the group's four members on port 0, at least one round and at most one for each of the four faults, as interface section 5.3 states.
Every chunk then completes from the owners' resends.

The memory-error steps of top_coll_ecc are listed in the following table.
Each flip is placed in bank 1 by the testbench's array taps of section 5.
The scenario is shared_port with the groups made allreduce, reduce-scatter and all-gather in turn, so the all-gather group has several members on each of three ports and the reduce-scatter group eight members on two.
An accumulator flip lands in the half of the array that holds the chunk's slot, whose parity is not seen at the ports.
For the reduce-scatter step the test arms one half before the first member's send and moves to the other when that write missed it, for up to four chunks.

==========================  ==========================================================================================
Flip                        Expected
==========================  ==========================================================================================
All-gather accumulator      Armed in the even half for one chunk and in the odd half for the next; never seen,
                            because the chunk's one contribution completes it without reading a word: no abort
                            NACK, no ECC count or interrupt cause, no tuser, the results right
All-gather result           Every member's packet with tuser on its last beat, and the ecc_error flag on every one
                            but at most the first of each port's copy, one ECC_UNCORR count for each port that has
                            members, ecc_uncorr and first_error set, a capture of kind 1, no abort NACK
Reduce-scatter result       The owner's packet alone with tuser, one to as many ECC_UNCORR counts as ports with
                            members, no abort NACK
Reduce-scatter accumulator  The chunk aborted when the second member's add reads the word, one abort NACK to every
                            member, and the owner's result right after the resends
==========================  ==========================================================================================

Interface section 5.9 has only the owner's port copy a reduce-scatter result, so one ECC_UNCORR count is expected; the step accepts one up to as many as ports with members, and the run gives one.

In top_coll_teardown the torn groups are loaded again with their base 100 chunks past the last job's last chunk.
Each chunk number of the last job is sent again by every sender of that chunk (every member in allreduce and reduce-scatter, the owner in all-gather) within 400 cycles of the load, among the new job's first sends.
Each of these copies falls before the new base, so each port's late counter and each group's redundant counter must rise by exactly the stale copies sent, and every result of the new job must match the new job's expected values.

11. Second tree
===============

The tree testbench runs the second tree at PORTS 4 on the pair (two leaves under a root) and the chain (a leaf under an intermediate under a root).
The generator's ``--second-links`` option gives every edge a second link, a second parent port at the child and alt(p) at the parent, and the host model loads CFG1 bits 7:4 and ALT_PORTS from it.
Unless a test says otherwise, every engine is loaded with the recommended settings of interface section 5.10.6 for the testbench's round trip R, a TIMEOUT of 8R and three retries.
The tests are in ``dv/tree/kay_tree_second.svh`` and ``dv/tree/tree.list`` (multi-engine), and in ``dv/tree/kay_tree_tests_links.svh`` and ``dv/tree/links.list`` (one engine, the testbench playing the parent or the children).
The register tests are in ``dv/tb/kay_tb_tests_links.svh`` and ``dv/tb/links.list``.

11.1 Link model
---------------

Each link between an egress port of one engine and an ingress port of another passes through a link model in the switch-core model.
The up and down ways of a link can fail at a chosen cycle or on the next packet of a chosen opcode, and be repaired at a chosen cycle.
A failed way loses every packet, and a way can delay its packets through a FIFO of programmable latency, so that packets sent before a switch arrive after it.

The scoreboard checks every chunk at every member against the generator, counted once and bit for bit where the format allows, as in section 9.
At the end of a test it reads each engine's GROUP_LINK, GROUP_TOGGLES, tree_error and aborted counters and the link_toggle interrupt cause, and compares them with the test's expectation, which names the toggles of each engine or their range.
A test that promises no local abort and no tree error also fails on an abort NACK to a leaf member and on a tree error at any engine.
The switch-core model checks header bit 80 (held) and bits 82:81 (link_gen) of every packet against interface sections 5.10.2 and 5.10.5, and bits 127:83 against zero.

11.2 Tests with several engines
-------------------------------

The multi-engine tests are listed in the following table.

===========================  ====================================================================================
Test                         Checks
===========================  ====================================================================================
tree_second_quiet            Second links loaded and no failure: the same results as with the second ports
                             disabled, and no toggle
tree_second_fail_up          A leaf's first link fails up only in the middle of the run: every chunk completes at
                             every member, no local abort, no tree error, one toggle
tree_second_fail_down        The same with the link failing down only
tree_second_fail_both        The same with the link failing both ways
tree_second_result           The link fails as a result enters it
tree_second_abort            The link fails as an abort NACK enters it
tree_second_ack              The link fails as an acknowledgement enters it
tree_second_chain            The intermediate's uplink and the leaf's link fail together in the chain
tree_second_repair           A link fails, is repaired, and then the second link fails: the group goes back to
                             its first uplink
tree_second_edge_dead        Both links of an edge fail: local aborts and tree errors at the retry limit, and the
                             members' resends complete after the repair
tree_second_stale            A delayed old link delivers partials after a switch: each dropped as duplicate or
                             late, none counted twice, and the parent's port bit never moved back (ST-3)
tree_second_split            One child's second link and the other child's first link dead together (ST-1)
tree_second_acks_only        The up link fails while only acknowledgements are in flight (ST-4)
tree_second_healthy          A healthy child while the other child switches, at the recommended settings: no
                             local abort (ST-5)
tree_second_command          The LINK command under traffic moves a group off its first link and back with no loss
tree_second_teardown_load    Teardown and LOAD while a group is on its second uplink: LOAD resets it to the first
tree_second_short_life       A retained life shorter than rule 2 of interface section 5.10.6: the chunk ends as a
                             tree error
tree_second_min              A minimum tree through a switch
tree_second_max              A maximum chain through a switch
tree_second_exact            An exact E5M2 tree through a switch
===========================  ====================================================================================

11.3 Tests with one engine
--------------------------

In the tests of ``dv/tree/links.list`` the testbench plays the parent of a leaf (``tree_child_link_*``) or the two child engines of a root (``tree_parent_link_*``), sends each packet at a chosen cycle, and checks every packet the engine sends against the rules of interface section 5.10.

=============================  ==================================================================================
Test                           Checks
=============================  ==================================================================================
tree_child_link_timeout_pair   Two slots whose parent timeouts expire together toggle the group once
tree_child_link_abort_timeout  An abort with the held flag clear near a parent timeout, at three offsets, toggles
                               the group once each time
tree_child_link_busy           Five busy NACKs never toggle and are not counted
tree_child_link_abort_held     Five aborts with the held flag set never toggle and are not counted, and an abort
                               with the flag clear then toggles
tree_child_link_holdoff        Aborts inside the hold-off do not toggle, including one that crosses the resend on
                               the new link (ST-2), the first one after it toggles back, and a LINK starts the
                               same hold-off
tree_child_link_time_bound     A waiting slot ends locally at (retries + 1) parent timeouts from its first send
                               and counts a tree error
tree_child_link_result_other   A result on the link that is not current is accepted and acknowledged on the
                               current uplink
tree_child_link_reack          A result sent again for a completed chunk is acknowledged on both parent ports
                               (ST-4), checked with the ack_sent and late counters
tree_child_link_generation     The link generation in partials: 0 after LOAD, one more per toggle and LINK,
                               wrapping, and a LINK that resends a waiting slot at once
tree_child_link_retry_limit    A counted event beyond the retry limit ends the chunk without a toggle
tree_parent_link_replay_port   Results follow the port bit, replays leave on both ports, a partial one
                               generation behind leaves the bit, and a busy NACK leaves on the second port
tree_parent_link_queued_item   An item already queued on a held port stays on that port
tree_parent_link_held_flag     The held flag is set exactly when that child's partial was accepted, and the abort
                               follows the port bit
tree_parent_link_refusal_port  Busy, all-chunks busy and draining NACKs leave on the second port
=============================  ==================================================================================

The two parent timeouts of ``tree_child_link_timeout_pair`` come from two chunks whose last contributions arrive in the same cycle.
The timeout scanner visits one slot per cycle, so the two expiries are found in consecutive cycles, as close as the design allows.

The register tests at PORTS 4 are ``top_link_refusals``, 41 LOAD cases with each refusal of interface section 9.2 beside a context that must be taken, the readback of CFG1 bits 7:4 and ALT_PORTS and the link state after each taken LOAD, and ``top_link_registers``, which checks the LINK command (refused for a free group, a root and a leaf without a second parent port, no change when it names the current uplink, the generation wrapping), that a LINK is neither counted nor raises link_toggle, and that LOAD resets the link state.
The reference model of ``dv/model/kay_model_pkg.sv`` holds the LOAD rules and a per-group link state for these checks.
