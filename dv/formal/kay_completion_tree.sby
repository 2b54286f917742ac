# ============================================================================
# kay_completion_tree.sby
# Bounded proof of the per-slot tree states
# ============================================================================

[tasks]
slots2

[options]
mode bmc
depth 20
timeout 840

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D TREE -G SLOTS=2 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion_request.v kay_completion_finish.v kay_completion_local.v kay_completion_tree.v kay_completion_link.v kay_completion.v kay_completion_props.sv kay_completion_tree_props.sv kay_completion_formal.sv
prep -top kay_completion_formal

[files]
rtl/kay_defs.vh
rtl/kay_rr_arb.v
rtl/kay_ram_1r1w.v
rtl/kay_completion_request.v
rtl/kay_completion_finish.v
rtl/kay_completion_local.v
rtl/kay_completion_tree.v
rtl/kay_completion_link.v
rtl/kay_completion.v
dv/formal/kay_completion_timer_free.sv
dv/formal/kay_completion_props.sv
dv/formal/kay_completion_tree_props.sv
dv/formal/kay_completion_formal.sv
