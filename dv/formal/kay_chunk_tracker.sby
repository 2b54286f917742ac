# ============================================================================
# kay_chunk_tracker.sby
# Chunk tracker ownership, acceptance, slot count and order proofs
# ============================================================================

[tasks]
slots2 proofs
slots4 proofs
reach

[options]
proofs: mode bmc
reach: mode cover
reach: depth 16
slots2: depth 20
slots4: depth 16
timeout 840

[engines]
proofs: abc bmc3
reach: smtbmc yices

[script]
slots2: read_slang -D FORMAL -G SLOTS=2 --single-unit --top kay_chunk_tracker_formal kay_formal_groups.svh kay_rr_arb.v kay_ram_1r1w.v kay_tracker_slots.v kay_tracker_groups.v kay_tracker_decide.v kay_tracker_links.v kay_chunk_tracker.v kay_tracker_slots_props.sv kay_chunk_tracker_props.sv kay_tracker_links_props.sv kay_chunk_tracker_formal.sv
reach: read_slang -D FORMAL -G SLOTS=2 --single-unit --top kay_chunk_tracker_formal kay_formal_groups.svh kay_rr_arb.v kay_ram_1r1w.v kay_tracker_slots.v kay_tracker_groups.v kay_tracker_decide.v kay_tracker_links.v kay_chunk_tracker.v kay_tracker_slots_props.sv kay_chunk_tracker_props.sv kay_tracker_links_props.sv kay_chunk_tracker_formal.sv
slots4: read_slang -D FORMAL -G SLOTS=4 --single-unit --top kay_chunk_tracker_formal kay_formal_groups.svh kay_rr_arb.v kay_ram_1r1w.v kay_tracker_slots.v kay_tracker_groups.v kay_tracker_decide.v kay_tracker_links.v kay_chunk_tracker.v kay_tracker_slots_props.sv kay_chunk_tracker_props.sv kay_tracker_links_props.sv kay_chunk_tracker_formal.sv
prep -top kay_chunk_tracker_formal

[files]
rtl/kay_defs.vh
rtl/kay_rr_arb.v
rtl/kay_ram_1r1w.v
rtl/kay_tracker_slots.v
rtl/kay_tracker_groups.v
rtl/kay_tracker_decide.v
rtl/kay_tracker_links.v
rtl/kay_chunk_tracker.v
dv/formal/kay_formal_groups.svh
dv/formal/kay_tracker_slots_props.sv
dv/formal/kay_chunk_tracker_props.sv
dv/formal/kay_tracker_links_props.sv
dv/formal/kay_chunk_tracker_formal.sv
