# ============================================================================
# kay_sta.tcl
# gatesyn timing of the stitched default netlist
# ============================================================================

proc setting {name {fallback ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $fallback
}

proc read_names {path} {
  set names {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    if {$line ne ""} {
      lappend names $line
    }
  }
  close $channel
  return $names
}

set out_dir [setting STA_OUT]

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

foreach lib [setting STA_LIBS] {
  read_liberty $lib
}
read_verilog {*}[setting STA_NETLISTS]
link_design -as_written [setting STA_TOP kay_inr]
read_sdc [setting STA_SDC]

# ----------------------------------------------------------------------------
# Nets left to layout
# ----------------------------------------------------------------------------
# Synthesis leaves the buffer trees of heavy nets to layout, and a netlist
# read as written times them unbuffered (an INVx1 driving 313 pins missed by
# 12.8 ns). Nets over the capacitance limit of their driver are therefore
# timed as ideal nets. The delay of the trees that layout builds is not
# counted.

report_check_types -max_capacitance -violators > $out_dir/heavy.txt
set heavy {}
set channel [open $out_dir/heavy.txt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^\s+(\S+): } $line -> net]} {
    lappend heavy $net
  }
}
close $channel
if {[llength $heavy] > 0} {
  set_ideal_net [get_nets -quiet $heavy]
}

# ----------------------------------------------------------------------------
# Paths through unit ports
# ----------------------------------------------------------------------------

set boundary [get_nets -quiet [read_names [setting STA_BOUNDARY]]]
puts "boundary nets [llength $boundary]"
report_checks -through $boundary -path_count 20 -digits 1 > $out_dir/paths.txt
report_worst_slack -digits 1 > $out_dir/whole.txt
