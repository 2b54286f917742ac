+incdir+rtl
rtl/kay_fifo.v
rtl/kay_upcast_elem.v
rtl/kay_upcast.v
rtl/kay_rotator.v
rtl/kay_lane.v
rtl/kay_bank_sched.v
dv/checkers/kay_fifo_checker.sv
dv/checkers/kay_bank_sched_checker.sv
dv/checkers/kay_lane_checker.sv
dv/checkers/kay_upcast_checker.sv
dv/unit/bank_sched/tb_bank_sched.sv
