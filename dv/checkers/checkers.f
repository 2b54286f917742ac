dv/checkers/kay_acc_bank_checker.sv
dv/checkers/kay_bank_sched_checker.sv
dv/checkers/kay_chunk_tracker_checker.sv
dv/checkers/kay_completion_checker.sv
dv/checkers/kay_control_checker.sv
dv/checkers/kay_egress_checker.sv
dv/checkers/kay_fifo_checker.sv
dv/checkers/kay_ingress_checker.sv
dv/checkers/kay_lane_checker.sv
dv/checkers/kay_pkt_buffer_checker.sv
dv/checkers/kay_phase_checker.sv
dv/checkers/kay_replicator_checker.sv
dv/checkers/kay_upcast_checker.sv
dv/checkers/kay_acc_bank_cover.sv
dv/checkers/kay_completion_cover.sv
dv/checkers/kay_control_cover.sv
dv/checkers/kay_egress_cover.sv
dv/checkers/kay_inr_cover.sv
dv/checkers/kay_tracker_cover.sv
