+incdir+rtl
rtl/kay_fp32_add.v
dv/unit/fp32_add/tb_fp32_add.sv
