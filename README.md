# Kayes-INR

Kayes-INR is an in-network allreduce engine for the switch of an AI training cluster.
It sums gradient contributions in E4M3, E5M2, block-scaled MX E4M3 or MX E5M2, BF16 or FP16 from the members of up to 256 reduction groups in fp32, or in wide fixed point for exact E5M2 groups, or takes their minimum or maximum, and returns the result to every member.
A group can instead be a reduce-scatter group, whose chunks are reduced as before and returned to each chunk's owner alone, or an all-gather group, whose owner's one contribution per chunk is returned to every member in the output format.
A group in a reduction tree can be given a second link on each edge, over which it carries its chunks around a failed link.
The default build has eight 1,024-bit AXI4-Stream ports in each direction, reduces 1,024 fp8 elements per cycle, keeps 64 chunks of 2,048 elements in flight and targets 450 MHz in ASAP7.
The RTL is Verilog-2005, and the testbench and checkers are SystemVerilog.

## Block diagram

```
 s_axis[p] --> ingress[p] --> packet buffer[p] --> lane[p] + upcast --+
                  |                                   ^               |  rotation: lane p -> bank (p+t) mod PORTS
            lookup arbiter        chunk tracker ------+               v
                  |                 ^      |                 accumulator bank[b]
 s_axil -----> control             |      v                (fp32 adders, SECDED)
 (registers,   (group table,   completion and timeout <-- row events  |
  counters,     counters)           |                                 v
  irq)                          replicator                  result-buffer slice[b]
                                    |                                 |  rotation: slice (q+t) mod PORTS -> port q
 m_axis[q] <-- egress[q] <-- result queue[q] <-- downcast[q] <--------+
```

## Features

* Eight AXI4-Stream slave and master ports (PORTS 2 to 8), 1,024-bit beats (LANES 32 to 128 bytes).
* Contributions in E4M3, E5M2, BF16, FP16, or MX E4M3 and MX E5M2 with an E8M0 scale per 32 elements in the header beat, all with a power-of-two input scale. The upcast to fp32 is exact for E4M3, E5M2 and FP16. A BF16 or MX value outside fp32's normal range is flushed to zero or clamped to the largest finite value, and sets the range flag.
* fp32 accumulation with round-to-nearest-even; E4M3 sums are exact and independent of arrival order, and the other formats' sums lie within the recursive-summation bound. A finite sum that would overflow is clamped to the largest finite value and sets the range flag, so infinity comes only from an infinite input.
* Exact E5M2 groups: a group loaded with the exact flag accumulates each element as a 62-bit fixed-point count with a 2-bit state in a pair of slots, so its result is the exact sum rounded once into the output format whatever the arrival order. In a tree each engine rounds its own exact sum once. Up to SLOTS/2 exact chunks are in flight, and free slot pairs are kept for them where possible.
* A reduction operator per group: sum, or the IEEE 754-2019 minimum or maximum, which are exact for both input formats and in tree mode. The operator travels in every packet header, and a contribution, partial or result of another operator is dropped and counted as a format mismatch.
* Results in fp32, bf16, fp16, E4M3 or E5M2 with an output scale, one rounding, saturating or non-saturating overflow, and sticky saturated and range flags in the result header, the completion record and the status packet, carried up and down a reduction tree.
* 256 group contexts loaded atomically over AXI4-Lite, with teardown that drains chunks in flight.
* SLOTS chunks in flight (8 to 64), per-group slot quota, busy NACKs at once when no slot is free, timeouts and abort NACKs.
* Reduce-scatter and all-gather groups with strided chunks: chunk c belongs to rank c mod N of the group's N members. A reduce-scatter result goes to the owner alone; an all-gather chunk is the owner's contribution converted once, sent to every member, and comes back bit for bit for E4M3, E5M2 and FP16 with matching formats and scales. An all-gather contribution lost to a payload fault after a clean header is answered at once with an abort NACK. The collective travels in every header, and a packet of another collective is dropped as a format mismatch.
* Tree mode: leaf, intermediate and root engines exchange fp32 partials and results, with acknowledgements, replays, parent timeouts, retry limits and a tree epoch, so that a lost or errored message, a teardown or a reset never corrupts a sum. Every partial carries the engine's own sum: a resend that has not started when the parent's result is accepted is not sent, and a held uplink delays neither the results nor the replays to members and children.
* A second tree per group: a leaf or intermediate group can have a second parent port and a parent a second port for the port of each child engine, and the group moves to the other link on a parent timeout or an abort NACK that shows its own partial lost, with a hold-off, a two-bit link generation in partials, a held flag in abort NACKs, acknowledgements sent again and replays on both links, a LINK command, a per-group link status register, toggle counters and an interrupt. Every chunk completes with one link of an edge failed in either direction or both. The feature is not yet closed as a release (KI-40).
* Work queues with an entry for every slot and a mark for every group, so a held egress port delays only its own packets.
* Every dropped packet counted under exactly one reason per port and per group; per-group counters, completion records with sticky flags, a status packet to every member when a group's drain ends, first-error capture, ECC counters and an interrupt.
* SECDED on the accumulator and result-buffer arrays; a double-bit error aborts the chunk or flags the result.
* Latin-square rotation between lanes and banks and between result slices and egress ports, with no arbitration.
* Identification registers with the build parameters and the release number (VERSION reads 1.4), described in `sw/kay_regs.h`.

Open items and weaknesses are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

The following figures were measured by the make target named in each row.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Throughput, 8 ports, 32 groups of 8, skew 800, 20,000 cycles | >= 97% accepted | 99.71% (9,378 of 9,405) | `make test-long` |
| Throughput, the same with every group a maximum group | >= 97% accepted | 99.99% (9,406 of 9,407) | `make test-long` |
| Throughput, the same with MX E4M3 contributions | >= 97% accepted | 99.60% (9,367 of 9,405) | `make test-long` |
| Throughput, the same with BF16 contributions (33-beat packets) | >= 97% accepted | 99.98% (4,845 of 4,846) | `make test-long` |
| Throughput, the same with exact E5M2 groups, skew up to 400 | >= 97% accepted | 99.99% (9,409 of 9,410) | `make test-long` |
| Throughput, exact E5M2 groups at skew 800 | no limit | 5.51% (518 of 9,406): the 32 groups share 32 slot pairs (4.42% in release 1.4) | `make test-long` |
| Latency, lone final contribution | <= 64 cycles | 45 cycles | `make test-long` |
| Latency, all members in one cycle | <= 64 cycles | 64 cycles | `make test-long` |
| Latency, lone final contribution in each of the six input formats, to a group of each operator | <= 64 cycles | 45 cycles in every case (64 with all members in one cycle) | `make test-long` |
| Latency, lone final contribution to an exact E5M2 group | <= 64 cycles | 45 cycles (64 with all members in one cycle) | `make test-long` |
| Throughput, the same with every group a reduce-scatter group | >= 97% accepted | 99.48% (9,359 of 9,408) | `make test-long` |
| All-gather, 8 members one per port, one chunk per member every 136 cycles at a random offset, skew 400, 20,000 cycles | >= 97% of offered result beats | 99.79% (158,372 of 158,712), 1,167 of 1,167 contributions accepted; refused contributions do not count in this figure (KI-33) | `make test-long` |
| All-gather with random gaps at line rate, every member back to back, and 2% of packets corrupted | no limit | random gaps 98.95% of offered result beats (1,113 of 3,504 contributions accepted, the rest refused busy and resent); back to back 98.77% (1,150 of 5,513 accepted); 2% corrupted (70 packets) 98.88%; every result right and every chunk delivered in all three | `make test-long` |
| Latency, lone final reduce-scatter contribution to the owner's first result beat, and lone all-gather contribution to every member's | <= 64 cycles | 45 cycles each (32 owner-port samples for reduce-scatter, 256 member-port samples for all-gather) | `make test-long` |
| Robustness, 16 groups of 8, four of them faulty, quota 4 and TIMEOUT 3,000 in every group, 6,000 cycles, 2% of offered packets corrupted | >= 95% clean goodput | 101.2% of the fault-free run (2.38% measured), no wrong result | `make test-long` |
| Robustness, every member corrupting 2% | no limit | 86.9% of chunks completed, no wrong result | `make test-long` |
| Tree, two leaves and a root at the reduced build, 512-element E4M3 chunks, quota 8, 20-cycle links, all 24 chunks at once | no limit | leaf parent links 54.3% and 59.4% busy (8.31 and 9.09 partials per 1,000 cycles, with busy NACKs from the root), latency 267 to 1,975 cycles from the last leaf contribution to the first result beat | `make test-long` |
| Tree, the same with one chunk every 2,000 cycles | no limit | parent links 3.6% busy (0.54 partials per 1,000 cycles), latency 268 cycles at the root's members and 489 to 517 at the leaves' | `make test-long` |
| Second tree, the tree load on a pair with second links at PORTS 4, leaf A's first link failing up after 12 partials | every chunk at every member right, no local abort, no tree error | passed; 16 chunks in flight at the failure, their extra latency at leaf A 2,294 cycles mean and 4,140 max; 12.9 partials per 1,000 cycles on the second link after the switch | `make test-long` |
| Second tree, the same with the link failing both ways | the same | passed; extra latency 2,775 mean, 4,505 max; 10.1 partials per 1,000 cycles on the second link; the healthy leaf B toggled once (KI-43) | `make test-long` |
| Second tree, the same with the link failing down only | the same | passed; extra latency 1,494 mean, 3,143 max; 12.4 partials per 1,000 cycles on the second link | `make test-long` |
| Unit, top-level, tree and proof-property tests | all pass | 253 passed, 0 failed, and `top_buffer_wide` known failing (KI-21) | `make test` |
| Line and branch coverage of the RTL, Verilator models of the test lists | >= 90% each | lines 99.9% (805 of 806), branches 99.5% (1,170 of 1,176) | `make coverage` |
| Cover points of the test plan | every point hit or waived | 645 points, every one hit but the three 64-member owner bins, which are waived because their only test runs at the default build, whose model the run leaves out | `make coverage` |
| CI command | <= 120 min on two cores (CI's limit), aimed at 90 min there | passed in 35 min 48 s on all eight cores of commit `c77fcf2` (182 min of processor time, 3.4 GB peak); on two cores commit `b548333` took 91 min 27 s and failed on two coverage-model time-outs since mended, and the last commit's two-core time was not measured (KI-29) | `.ci/run` |
| Planted RTL faults (deliberate test bugs) | killed, proved equivalent or waived | 177 of 180 killed, 1 proved equivalent, 2 waived (row 89 left the table with its line) | `make mutants` |
| Proofs at small sizes | all pass | 34 of 34 (bounded depths in doc/formal.rst) | `make formal` |
| Murphi models of the chunk protocol, bank pipeline and tree exchange | all pass | every configuration as expected in release 1.4; the new two-link tree model: 6 configurations pass (the largest 373,982 states in 108 s) and 8 give their expected counterexamples (`make model-links`); the other models were not run again | `make model` |
| Default build at 450 MHz, slow corner, synthesis estimate of each unit | >= 0 ps | egress +7 ps, bank scheduler +9 ps, bank with the exact lanes +18 ps, top level +29 ps, ingress +70 ps; 7.27 M cells, 87,655 more than release 1.4 | `make synth` |
| Default build, paths between units, whole-netlist timing | >= 0 ps | +125.6 ps (`rst_n` to `m_axis_tvalid[0]`), rotation phase paths +1,038.3 ps | `make synth` |
| Reduced build (2, 32, 8, 8) layout at 450 MHz | no violation | setup +151.5 ps WC and +657.0 ps BC, hold +35.3 ps WC and +12.2 ps BC, 0 router DRC, every net routed, routed netlist equivalent, netlist test and reset from X pass (the target fails on any of these) | `make pnr` |

This is release 1.4 of the block, which adds reduce-scatter and all-gather groups to release 1.3, with the second tree per group built and tested beside it; the VERSION register reads 1.4.
The second tree is not yet released as 1.5, because its closure is incomplete (KI-40).
The test, mutant, proof, coverage and CI rows come from the CI command on a clean clone of the last commit that changed the RTL, the tests or the mutant table, named in the CI row.
The `make test-long` rows were measured on the last RTL (commits `20e6c5e` and `0c7c5b9`, which gave every figure of the earlier runs on commit `deb30ce` again); the figures of groups without second ports moved slightly from release 1.4 with every target kept (the cause was not looked into), and the tree figures moved with the later start of each partial (microarchitecture, section 9.3).
The `make synth` and `make pnr` rows come from runs on commits `29f33fc` and `6e15431`, which have the last RTL.

The synthesis and layout flow, its settings and what it did not run are described in [doc/implementation.rst](doc/implementation.rst).

## Building and testing

The test command is:

```
make lint elab formal mutants test coverage
```

`make lint` runs Verilator and slang on the shipped builds, and `make elab` checks that synthesis reads the design without latches, loops, undriven or multiply driven nets.
`make formal` runs the SymbiYosys proofs, `make mutants` runs the 180 planted RTL faults against their tests or proves them equivalent, `make test` runs the unit, top-level and tree tests in the simulator, and `make coverage` runs the tests that together hit every point again in Verilator models, enforces the line and branch limit and reports the cover points.
For release 1.3 the whole command took 64 minutes on 2 cores (122 minutes of processor time, 3.3 GB peak) and 33 minutes on 8 cores (136 minutes of processor time); the last RTL took 34 minutes on 8 cores (162 minutes of processor time), and the two-core runs are described in KI-29.
Other targets are `make test-long` (performance targets), `make model` (Murphi models, which need the rumur package), `make synth` and `make pnr`.
The commands of the team's simulation, synthesis, layout and equivalence tools are kept in [tools/](tools/README.rst).
Python 3 with NumPy and ml_dtypes generates the test data.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | Design, `kay_inr.f` file list, `kay_defs.vh` shared codes |
| `dv/` | Testbenches, checkers, reference model, generator, models, proofs, mutants |
| `doc/` | Specification (`interface.rst`), microarchitecture, verification, reviews |
| `syn/` | Constraints and layout configuration |
| `sw/` | C register header `kay_regs.h` |
| `tools/` | Team tool commands |
