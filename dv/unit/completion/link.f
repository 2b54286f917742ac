+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_rr_arb.v
rtl/kay_completion_link.v
dv/unit/completion/tb_completion_link.sv
