+incdir+rtl
+incdir+dv/tree
-f rtl/kay_inr.f
-f dv/checkers/checkers.f
dv/tb/kay_axis_if.sv
dv/tb/kay_axil_if.sv
dv/tree/kay_tree_pkg.sv
dv/tb/kay_tb_protocol.sv
dv/tree/kay_tree_ram_tap.sv
dv/tree/kay_tree_decision_tap.sv
dv/tree/tb_tree.sv
