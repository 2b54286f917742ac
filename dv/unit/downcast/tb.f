+incdir+rtl
rtl/kay_sat_check_elem.v
rtl/kay_sat_check.v
rtl/kay_downcast_elem.v
rtl/kay_downcast.v
dv/checkers/kay_arith_checker.sv
dv/unit/downcast/tb_downcast.sv
