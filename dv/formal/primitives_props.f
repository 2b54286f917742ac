+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_rr_arb.v
dv/checkers/kay_fifo_checker.sv
dv/formal/kay_fifo_props.sv
dv/formal/kay_rr_arb_props.sv
dv/unit/ingress/tb_primitives.sv
