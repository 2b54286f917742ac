# ============================================================================
# kay_fifo.sby
# FIFO order and occupancy proofs at five depths
# ============================================================================

[tasks]
d1
d2
d3
d4
d5

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
d1: read_slang -D FORMAL -G DEPTH=1 --top kay_fifo_formal kay_fifo.v kay_fifo_props.sv kay_fifo_formal.sv
d2: read_slang -D FORMAL -G DEPTH=2 --top kay_fifo_formal kay_fifo.v kay_fifo_props.sv kay_fifo_formal.sv
d3: read_slang -D FORMAL -G DEPTH=3 --top kay_fifo_formal kay_fifo.v kay_fifo_props.sv kay_fifo_formal.sv
d4: read_slang -D FORMAL -G DEPTH=4 --top kay_fifo_formal kay_fifo.v kay_fifo_props.sv kay_fifo_formal.sv
d5: read_slang -D FORMAL -G DEPTH=5 --top kay_fifo_formal kay_fifo.v kay_fifo_props.sv kay_fifo_formal.sv
prep -top kay_fifo_formal

[files]
rtl/kay_fifo.v
dv/formal/kay_fifo_props.sv
dv/formal/kay_fifo_formal.sv
