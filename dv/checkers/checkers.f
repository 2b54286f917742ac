dv/checkers/kay_control_checker.sv
dv/checkers/kay_fifo_checker.sv
dv/checkers/kay_ingress_checker.sv
dv/checkers/kay_pkt_buffer_checker.sv
