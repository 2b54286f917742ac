+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_rr_arb.v
rtl/kay_completion_timer.v
rtl/kay_completion_request.v
rtl/kay_completion_finish.v
rtl/kay_completion_local.v
rtl/kay_completion_tree.v
rtl/kay_completion_link.v
rtl/kay_completion.v
dv/checkers/kay_completion_checker.sv
dv/unit/tracker/tb_completion_drain.sv
