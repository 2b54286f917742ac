+incdir+rtl
+incdir+dv/unit
rtl/kay_exact_add.v
dv/checkers/kay_arith_checker.sv
dv/unit/exact_add/tb_exact_add.sv
