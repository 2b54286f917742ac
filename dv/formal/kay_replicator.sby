# ============================================================================
# kay_replicator.sby
# Owner-only result and abort item proofs
# ============================================================================

[tasks]
owner
owner_reach

[options]
owner: mode bmc
owner: depth 16
owner_reach: mode cover
owner_reach: depth 16
timeout 600

[engines]
owner: abc bmc3
owner_reach: smtbmc yices

[script]
owner: read_slang -D FORMAL --single-unit --top kay_replicator_formal kay_formal_groups16.svh kay_ram_1r1w.v kay_fifo.v kay_rr_arb.v kay_work_marks.v kay_work_port.v kay_replicator.v kay_replicator_owner_props.sv kay_replicator_formal.sv
owner_reach: read_slang -D FORMAL -D REACH --single-unit --top kay_replicator_formal kay_formal_groups16.svh kay_ram_1r1w.v kay_fifo.v kay_rr_arb.v kay_work_marks.v kay_work_port.v kay_replicator.v kay_replicator_owner_props.sv kay_replicator_formal.sv
prep -top kay_replicator_formal
# The part-selects at a slot index leave undefined bits beyond the vector,
# which the AIG writer refuses, so they become free inputs
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/kay_defs.vh
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_rr_arb.v
rtl/kay_work_marks.v
rtl/kay_work_port.v
rtl/kay_replicator.v
dv/formal/kay_formal_groups16.svh
dv/formal/kay_replicator_owner_props.sv
dv/formal/kay_replicator_formal.sv
