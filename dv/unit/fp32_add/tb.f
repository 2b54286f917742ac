+incdir+rtl
rtl/kay_fp32_add.v
dv/checkers/kay_arith_checker.sv
dv/unit/fp32_add/tb_fp32_add.sv
