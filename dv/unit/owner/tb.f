+incdir+rtl
rtl/kay_owner.v
dv/unit/owner/tb_owner.sv
