+incdir+rtl
rtl/kay_ram_1r1w.v
dv/unit/ram/tb_ram.sv
