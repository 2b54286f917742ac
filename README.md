# Kayes-INR

Kayes-INR is an in-network allreduce engine for the switch of an AI training cluster.
It sums E4M3 or E5M2 gradient contributions from the members of up to 256 reduction groups in fp32 and returns the result to every member.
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
* Contributions in E4M3 or E5M2 with a power-of-two input scale, exact upcast to fp32.
* fp32 accumulation with round-to-nearest-even; E4M3 sums are exact and independent of arrival order.
* Results in fp32, bf16, E4M3 or E5M2 with an output scale, one rounding, saturating or non-saturating overflow, and a sticky saturated flag in the result header.
* 256 group contexts loaded atomically over AXI4-Lite, with teardown that drains chunks in flight.
* SLOTS chunks in flight (8 to 64), per-group slot quota, busy NACKs at once when no slot is free, timeouts and abort NACKs.
* Tree mode: leaf, intermediate and root engines exchange fp32 partials and results, with acknowledgements, replays, parent timeouts, retry limits and a tree epoch, so that a lost or errored message, a teardown or a reset never corrupts a sum.
* Work queues with an entry for every slot and a mark for every group, so a held egress port delays only its own packets.
* Every dropped packet counted under exactly one reason per port and per group; per-group counters, completion records with sticky flags, a status packet to every member when a group's drain ends, first-error capture, ECC counters and an interrupt.
* SECDED on the accumulator and result-buffer arrays; a double-bit error aborts the chunk or flags the result.
* Latin-square rotation between lanes and banks and between result slices and egress ports, with no arbitration.

Open items and weaknesses are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

The following figures were measured by the make target named in each row.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Throughput, 8 ports, 32 groups of 8, skew 800, 20,000 cycles | >= 97% accepted | 99.85% (9,395 of 9,409) | `make test-long` |
| Latency, lone final contribution | <= 64 cycles | 42 cycles | `make test-long` |
| Latency, all members in one cycle | <= 64 cycles | 61 cycles | `make test-long` |
| Robustness, 2% of offered packets corrupted (2.24% measured) | >= 95% clean goodput | 101.2% of the fault-free run, no wrong result | `make test-long` |
| Robustness, every member corrupting 2% | no limit | 75.5% of chunks completed, no wrong result | `make test-long` |
| Unit, top-level and tree tests | all pass | 120 passed, 0 failed | `make test` |
| Planted RTL faults (deliberate test bugs) | killed or waived | 30 of 30 killed | `make mutants` |
| Proofs at small sizes | all pass | 19 of 19 (bounded depths in doc/formal.rst) | `make formal` |
| Murphi models of the chunk protocol, bank pipeline and tree exchange | all pass | see doc/model_checking.rst | `make model` |
| Default build at 450 MHz, slow corner, synthesis estimate | >= 0 ps | 0 ps (bank operand select), 3.75 M cells | `make synth` |
| Reduced build (2, 32, 8, 8) layout at 450 MHz | no violation | setup +282.7 ps WC, hold +10.4 ps BC, 0 DRC, every net routed, routed netlist equivalent, netlist test and reset from X pass | `make pnr` |
| Line and branch coverage (Verilator points, top-level and unit selection) | 90% (not enforced yet) | lines 97.2% (621 of 639), branches 97.4% (840 of 862) | `make coverage` |

The throughput, latency and robustness figures were measured on commit `8f451ce`, whose flat path is that of the landed design, the coverage figures on `b2a16bb`, and the other figures on `ce20679`.

The synthesis and layout flow, its settings and what it did not run are described in [doc/implementation.rst](doc/implementation.rst).

## Building and testing

The test command is:

```
make lint elab formal mutants test coverage
```

`make lint` runs Verilator and slang on the shipped builds, and `make elab` checks that synthesis reads the design without latches, loops, undriven or multiply driven nets.
`make formal` runs the SymbiYosys proofs, `make mutants` runs the 30 planted RTL faults against their tests, and `make test` runs the unit, top-level and tree tests.
The whole command took 11 minutes on 8 cores (67 minutes of processor time).
Other targets are `make test-long` (performance targets), `make coverage`, `make model` (Murphi models), `make synth` and `make pnr`.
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
