# ============================================================================
# kay_inr.sdc
# Timing constraints of kay_inr, 450 MHz
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_period 2222

create_clock -name clk -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The neighbouring logic runs on the same clock and may use a quarter of the
# period on each side of a port. The earliest input change is the fast
# clock-to-output of a neighbouring register, and the receiver of an output
# holds for up to 40 ps after the edge.

set input_max  [expr {0.25 * $clock_period}]
set input_min  50
set output_max [expr {0.25 * $clock_period}]
set output_min -40

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
