+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_stats_port.v
rtl/kay_stats.v
rtl/kay_regs.v
rtl/kay_group_table.v
rtl/kay_control.v
dv/checkers/kay_control_checker.sv
dv/unit/control/tb_control.sv
