# ============================================================================
# kay_completion.sby
# Completion proofs by induction, and a bounded tree-mode run
# ============================================================================

[tasks]
slots2 proofs
slots4 proofs
slots8 proofs
reach
tree

[options]
proofs: mode prove
proofs: depth 4
reach: mode cover
reach: depth 29
reach: vcd_sim on
tree: mode bmc
tree: depth 20
timeout 1500

[engines]
proofs: smtbmc bitwuzla
reach: smtbmc bitwuzla
tree: smtbmc bitwuzla

[script]
slots2: read_slang -D FORMAL -G SLOTS=2 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion_request.v kay_completion_finish.v kay_completion_local.v kay_completion_tree.v kay_completion_link.v kay_completion.v kay_completion_props.sv kay_completion_formal.sv
reach: read_slang -D FORMAL -G SLOTS=2 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion_request.v kay_completion_finish.v kay_completion_local.v kay_completion_tree.v kay_completion_link.v kay_completion.v kay_completion_props.sv kay_completion_formal.sv
slots4: read_slang -D FORMAL -G SLOTS=4 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion_request.v kay_completion_finish.v kay_completion_local.v kay_completion_tree.v kay_completion_link.v kay_completion.v kay_completion_props.sv kay_completion_formal.sv
slots8: read_slang -D FORMAL -G SLOTS=8 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion_request.v kay_completion_finish.v kay_completion_local.v kay_completion_tree.v kay_completion_link.v kay_completion.v kay_completion_props.sv kay_completion_formal.sv
tree: read_slang -D FORMAL -D TREE -G SLOTS=2 --top kay_completion_formal kay_rr_arb.v kay_ram_1r1w.v kay_completion_timer_free.sv kay_completion_request.v kay_completion_finish.v kay_completion_local.v kay_completion_tree.v kay_completion_link.v kay_completion.v kay_completion_props.sv kay_completion_formal.sv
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
dv/formal/kay_completion_formal.sv
