# ============================================================================
# kay_stats.sby
# Per-group counter proofs
# ============================================================================

[tasks]
counts
drops

[options]
mode prove
counts: depth 5
timeout 1200

[engines]
counts: smtbmc yices
drops: abc pdr

[script]
counts: read_slang -D FORMAL --single-unit --top kay_stats_formal kay_formal_groups.svh kay_ram_1r1w.v kay_fifo.v kay_rr_arb.v kay_stats_port.v kay_stats_port2.v kay_stats_rmw.v kay_stats_group.v kay_stats_record.v kay_first_error.v kay_stats.v kay_stats_props.sv kay_stats_formal.sv
drops: read_slang -D FORMAL --single-unit --top kay_stats_drop_formal kay_formal_groups.svh kay_ram_1r1w.v kay_fifo.v kay_rr_arb.v kay_stats_rmw.v kay_stats_group.v kay_stats_drop_props.sv kay_stats_drop_formal.sv
counts: prep -top kay_stats_formal
drops: prep -top kay_stats_drop_formal

[files]
rtl/kay_defs.vh
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_rr_arb.v
rtl/kay_stats_port.v
rtl/kay_stats_port2.v
rtl/kay_stats_rmw.v
rtl/kay_stats_group.v
rtl/kay_stats_record.v
rtl/kay_first_error.v
rtl/kay_stats.v
dv/formal/kay_formal_groups.svh
dv/formal/kay_stats_props.sv
dv/formal/kay_stats_formal.sv
dv/formal/kay_stats_drop_props.sv
dv/formal/kay_stats_drop_formal.sv
