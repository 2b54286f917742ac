+incdir+rtl
rtl/kay_upcast_elem.v
rtl/kay_upcast.v
dv/checkers/kay_upcast_checker.sv
dv/unit/upcast/tb_upcast.sv
