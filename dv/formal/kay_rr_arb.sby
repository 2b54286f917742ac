# ============================================================================
# kay_rr_arb.sby
# Round-robin arbiter proofs at two to eight requesters
# ============================================================================

[tasks]
n2
n3
n4
n8

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
n2: read_slang -D FORMAL -G N=2 --top kay_rr_arb_formal kay_rr_arb.v kay_rr_arb_props.sv kay_rr_arb_formal.sv
n3: read_slang -D FORMAL -G N=3 --top kay_rr_arb_formal kay_rr_arb.v kay_rr_arb_props.sv kay_rr_arb_formal.sv
n4: read_slang -D FORMAL -G N=4 --top kay_rr_arb_formal kay_rr_arb.v kay_rr_arb_props.sv kay_rr_arb_formal.sv
n8: read_slang -D FORMAL -G N=8 --top kay_rr_arb_formal kay_rr_arb.v kay_rr_arb_props.sv kay_rr_arb_formal.sv
prep -top kay_rr_arb_formal

[files]
rtl/kay_rr_arb.v
dv/formal/kay_rr_arb_props.sv
dv/formal/kay_rr_arb_formal.sv
