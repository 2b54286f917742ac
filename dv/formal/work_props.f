+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_rr_arb.v
rtl/kay_secded_dec.v
rtl/kay_sat_check_elem.v
rtl/kay_downcast_elem.v
rtl/kay_downcast.v
rtl/kay_work_marks.v
rtl/kay_work_port.v
rtl/kay_replicator.v
rtl/kay_result_xbar.v
rtl/kay_egress_copy.v
rtl/kay_egress_sender.v
rtl/kay_egress.v
dv/checkers/kay_fifo_checker.sv
dv/checkers/kay_egress_checker.sv
dv/checkers/kay_replicator_checker.sv
dv/formal/kay_work_port_props.sv
dv/formal/kay_work_marks_props.sv
dv/formal/kay_replicator_owner_props.sv
dv/unit/egress/tb_egress.sv
