+incdir+rtl
rtl/kay_upcast_elem.v
rtl/kay_upcast.v
dv/unit/upcast/tb_upcast.sv
