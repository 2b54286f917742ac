+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_rr_arb.v
rtl/kay_lookup_arb.v
rtl/kay_pkt_buffer.v
rtl/kay_owner.v
rtl/kay_ingress.v
dv/checkers/kay_ingress_checker.sv
dv/checkers/kay_pkt_buffer_checker.sv
dv/unit/ingress/tb_ingress.sv
