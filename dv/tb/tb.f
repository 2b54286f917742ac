+incdir+rtl
+incdir+dv/tb
-f rtl/kay_inr.f
-f dv/checkers/checkers.f
dv/model/kay_model_pkg.sv
dv/tb/kay_axis_if.sv
dv/tb/kay_axil_if.sv
dv/tb/kay_tb_pkg.sv
dv/tb/kay_tb_protocol.sv
dv/tb/tb.sv
