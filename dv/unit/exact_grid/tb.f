+incdir+rtl
+incdir+dv/unit
rtl/kay_exact_grid.v
dv/checkers/kay_arith_checker.sv
dv/unit/exact_grid/tb_exact_grid.sv
