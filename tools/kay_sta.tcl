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
# Paths between units
# ----------------------------------------------------------------------------
# A net at a unit port also feeds logic on the side of its driver, so the
# paths are taken through the load pins on the other side alone. Those of a
# net driven by a port of the top count too.

set pattern {^(}
append pattern [join [lmap place [read_names [setting STA_INSTANCES]] {
  string map {. \\. [ \\[ ] \\]} $place
}] |]
append pattern {)\.}

proc side {name} {
  if {[regexp $::pattern $name -> place]} {
    return $place
  }
  return top
}

set boundary [get_nets -quiet [read_names [setting STA_BOUNDARY]]]
set crossing {}
foreach net $boundary {
  set drivers {}
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "output"} {
      lappend drivers [side [get_full_name $pin]]
    } else {
      lappend loads $pin
    }
  }
  set source [expr {[llength $drivers] == 1 ? [lindex $drivers 0] : "top"}]
  foreach pin $loads {
    if {[side [get_full_name $pin]] ne $source} {
      lappend crossing $pin
    }
  }
}
puts "boundary nets [llength $boundary]"
puts "crossing pins [llength $crossing]"
if {[llength $crossing] == 0} {
  error "no load pin across a unit port"
}

report_checks -through $crossing -path_count 20 -digits 1 > $out_dir/paths.txt
report_worst_slack -digits 1 > $out_dir/whole.txt

# ----------------------------------------------------------------------------
# Rotation phase copies
# ----------------------------------------------------------------------------
# The worst path that starts at a copy of the rotation phase, between units
# or not, for the record of that register's margin.

set phase_cells [get_cells -quiet -hierarchical {u_phase*phase_reg*}]
puts "phase registers [llength $phase_cells]"
if {[llength $phase_cells] == 0} {
  error "no rotation phase register found"
}
report_checks -from $phase_cells -path_count 1 -digits 1 > $out_dir/phase.txt
