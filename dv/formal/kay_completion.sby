# ============================================================================
# kay_completion.sby
# Completion coverage and abort drain proofs
# ============================================================================

[tasks]
slots2 proofs
slots4 proofs
reach

[options]
proofs: mode bmc
reach: mode cover
reach: depth 26
slots2: depth 28
slots4: depth 24
timeout 840

[engines]
proofs: abc bmc3
reach: smtbmc yices

[script]
slots2: read_slang -D FORMAL -G SLOTS=2 -G ROWS_USED=4 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion.v kay_completion_props.sv kay_completion_formal.sv
reach: read_slang -D FORMAL -G SLOTS=2 -G ROWS_USED=4 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion.v kay_completion_props.sv kay_completion_formal.sv
slots4: read_slang -D FORMAL -G SLOTS=4 -G ROWS_USED=2 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion.v kay_completion_props.sv kay_completion_formal.sv
prep -top kay_completion_formal

[files]
rtl/kay_defs.vh
rtl/kay_rr_arb.v
rtl/kay_ram_1r1w.v
rtl/kay_completion.v
dv/formal/kay_completion_timer_free.sv
dv/formal/kay_completion_props.sv
dv/formal/kay_completion_formal.sv
