+incdir+rtl
+incdir+dv/unit
rtl/kay_exact_round.v
dv/checkers/kay_arith_checker.sv
dv/unit/exact_round/tb_exact_round.sv
