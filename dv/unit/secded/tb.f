+incdir+rtl
rtl/kay_secded_enc.v
rtl/kay_secded_dec.v
dv/unit/secded/tb_secded.sv
