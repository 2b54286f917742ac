+incdir+rtl
rtl/kay_ram_1r1w.v
rtl/kay_fp32_add.v
rtl/kay_exact_grid.v
rtl/kay_exact_add.v
rtl/kay_exact_round.v
rtl/kay_secded_enc.v
rtl/kay_secded_dec.v
rtl/kay_sat_check_elem.v
rtl/kay_sat_check.v
rtl/kay_acc_bank.v
dv/checkers/kay_acc_bank_checker.sv
dv/checkers/kay_acc_bank_cover.sv
dv/unit/acc_bank/tb_acc_bank.sv
