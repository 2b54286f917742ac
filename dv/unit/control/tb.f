+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_rr_arb.v
rtl/kay_stats_port.v
rtl/kay_stats_port2.v
rtl/kay_stats_rmw.v
rtl/kay_stats_group.v
rtl/kay_stats_record.v
rtl/kay_first_error.v
rtl/kay_stats.v
rtl/kay_regs.v
rtl/kay_load_check.v
rtl/kay_group_table.v
rtl/kay_control.v
dv/checkers/kay_control_checker.sv
dv/checkers/kay_control_cover.sv
dv/unit/control/tb_control.sv
