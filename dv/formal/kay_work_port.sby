# ============================================================================
# kay_work_port.sby
# Work port loss, duplication, order, level and service proofs
# ============================================================================

[tasks]
live
induct
level
level_reach

[options]
live: mode bmc
live: depth 15
induct: mode prove
induct: depth 2
level: mode prove
level: depth 2
level_reach: mode cover
level_reach: depth 15
timeout 840

[engines]
live: abc bmc3
induct: smtbmc bitwuzla
level: smtbmc bitwuzla
level_reach: smtbmc yices

[script]
live: read_slang -D FORMAL -D LIVE --top kay_work_port_formal kay_ram_1r1w.v kay_fifo.v kay_work_port.v kay_work_port_props.sv kay_work_port_formal.sv
induct: read_slang -D FORMAL -D INDUCT --top kay_work_port_formal kay_ram_1r1w.v kay_fifo.v kay_work_port.v kay_work_port_props.sv kay_work_port_formal.sv
level: read_slang -D FORMAL -D INDUCT -D LEVEL --top kay_work_port_formal kay_ram_1r1w.v kay_fifo.v kay_work_port.v kay_work_port_props.sv kay_work_port_formal.sv
level_reach: read_slang -D FORMAL -D LEVEL --top kay_work_port_formal kay_ram_1r1w.v kay_fifo.v kay_work_port.v kay_work_port_props.sv kay_work_port_formal.sv
prep -top kay_work_port_formal

[files]
rtl/kay_defs.vh
rtl/kay_ram_1r1w.v
rtl/kay_fifo.v
rtl/kay_work_port.v
dv/formal/kay_work_port_props.sv
dv/formal/kay_work_port_formal.sv
