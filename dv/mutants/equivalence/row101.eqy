# ============================================================================
# row101.eqy
# Row 101 against the unchanged downcast
# ============================================================================
# The run folder holds the unchanged RTL in gold/ and the mutated copy in
# gate/. scripts/mutants.py sets the lane count of each run.

# Input buffers are left out, because with them every partition grew with
# the lane count.
[options]
insbuf off

[gold]
read_slang --top kay_downcast -G LANES=4 -I gold gold/kay_sat_check_elem.v gold/kay_downcast_elem.v gold/kay_downcast.v

[gate]
read_slang --top kay_downcast -G LANES=4 -I gate gate/kay_sat_check_elem.v gate/kay_downcast_elem.v gate/kay_downcast.v

[script]
prep -top kay_downcast
flatten

# ----------------------------------------------------------------------------
# Match points
# ----------------------------------------------------------------------------
# The upper half of a lane value differs for the 16-bit formats, so the lane
# values are left unmatched and only the ports, the registers and the lane
# results before packing are compared.

[match kay_downcast]
nodefault
gold-match clk,in_data,out_fmt,out_scale,sat_policy,out_data,out_overflow
gold-match *_reg
gold-match *.u_elem.result_mag,*.u_elem.result_sign

# Output word in one partition rather than one per bit
[collect kay_downcast]
join out_data

[strategy sat]
use sat
