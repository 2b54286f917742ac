# ============================================================================
# kay_acc_bank.sby
# Accumulator forwarding proof with integer adder stand-ins
# ============================================================================

[tasks]
lanes1
reach

[options]
lanes1: mode bmc
reach: mode cover
lanes1: depth 20
reach: depth 18
lanes1: timeout 1500
reach: timeout 840

[engines]
lanes1: abc bmc3
reach: smtbmc yices

[script]
read_slang -D FORMAL --top kay_acc_bank_formal kay_ram_1r1w.v kay_fp32_add_sum.sv kay_exact_sum.sv kay_secded_enc.v kay_secded_dec.v kay_sat_check_elem.v kay_sat_check.v kay_acc_bank.v kay_acc_bank_props.sv kay_acc_bank_formal.sv
prep -top kay_acc_bank_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/kay_defs.vh
rtl/kay_ram_1r1w.v
rtl/kay_secded_enc.v
rtl/kay_secded_dec.v
rtl/kay_sat_check_elem.v
rtl/kay_sat_check.v
rtl/kay_acc_bank.v
dv/formal/kay_fp32_add_sum.sv
dv/formal/kay_exact_sum.sv
dv/formal/kay_acc_bank_props.sv
dv/formal/kay_acc_bank_formal.sv
