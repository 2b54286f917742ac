# ============================================================================
# kay_work_port.sby
# Work port loss, duplication, order and service proofs
# ============================================================================

[tasks]
slots4
live

[options]
mode bmc
depth 15
timeout 840

[engines]
abc bmc3

[script]
slots4: read_slang -D FORMAL --top kay_work_port_formal kay_ram_1r1w.v kay_fifo.v kay_work_port.v kay_work_port_props.sv kay_work_port_formal.sv
live: read_slang -D FORMAL -D LIVE --top kay_work_port_formal kay_ram_1r1w.v kay_fifo.v kay_work_port.v kay_work_port_props.sv kay_work_port_formal.sv
prep -top kay_work_port_formal

[files]
rtl/kay_defs.vh
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_work_port.v
dv/formal/kay_work_port_props.sv
dv/formal/kay_work_port_formal.sv
