# ============================================================================
# kay_completion_link.sby
# Bounded proof of the uplink toggles and their hold-off
# ============================================================================

[tasks]
holdoff
reach

[options]
holdoff: mode bmc
holdoff: depth 24
reach: mode cover
reach: depth 16
timeout 1200

[engines]
holdoff: abc bmc3
reach: smtbmc bitwuzla

[script]
read_slang -D FORMAL -G SLOTS=2 -G GROUPS=4 --top kay_completion_link_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_link.v kay_completion_link_props.sv kay_completion_link_formal.sv
prep -top kay_completion_link_formal

[files]
rtl/kay_defs.vh
rtl/kay_rr_arb.v
rtl/kay_ram_1r1w.v
rtl/kay_completion_link.v
dv/formal/kay_completion_link_props.sv
dv/formal/kay_completion_link_formal.sv
