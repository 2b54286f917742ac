=======================
Kayes-INR Known Issues
=======================

1. Open items
=============

Every failing test, missed target, unmet check and feature not yet built is listed in the following table with its reason.

=====  ======================================  ==================================================================
Id     Item                                    Reason
=====  ======================================  ==================================================================
KI-1   Tree mode not built                     Leaf and intermediate roles, fp32 partials to a parent, results
                                               from a parent and the parent timeout are reserved in the header,
                                               context and registers; LOAD refuses a tree context
KI-2   Per-group counters and first-error      Registers reserved and read as zero
       capture not built
KI-3   Held egress port delays every           The replicator takes a completed chunk only when every port's
       group's results                         work queue (four items) has room, so once a held port's queue is
                                               full, results of groups without members on that port wait too;
                                               accumulation and decisions go on, but slots stay held longer
KI-4   Uneven bank load when PORTS does not    Row r goes to bank r mod PORTS, so with 3, 5, 6 or 7 ports the
       divide 16                               first banks receive one more row per chunk and saturate first
KI-5   Abort timing under bursts               Aborts are applied one per tracker event, so when many slots
                                               expire together the last abort may land after timeout + SLOTS + 16
KI-6   Line and branch coverage not            ``make coverage`` builds the top-level testbench with Verilator,
       measured                                and that build did not finish (its compiler was stopped at about
                                               10 GB per process, and a run on the loaded machine was stopped
                                               after 80 minutes), so the 90% coverage check is not in CI
KI-7   Egress idle cycles with PORTS 3, 5,     Each 16-row copy waits up to PORTS-1 cycles for its first slice,
       6 or 7                                  leaving 1 to 4 idle cycles per 17-beat packet at egress
KI-8   Default build misses 450 MHz by         ``make synth`` estimates -4 ps on the ``kay_fp32_add`` path from
       4 ps in the synthesis estimate          stage 1 to stage 2 in the accumulator banks; the reduced build
                                               meets it after layout (+92.6 ps at WC), and the default build
                                               is not laid out
=====  ======================================  ==================================================================
