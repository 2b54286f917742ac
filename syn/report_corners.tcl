# ============================================================================
# report_corners.tcl
# Setup and hold slack of the routed design per corner
# ============================================================================

# Runs after the final report, with the extracted parasitics loaded.

set summary [file join $::env(REPORTS_DIR) corners.rpt]
set paths   [file join $::env(REPORTS_DIR) corner_paths.rpt]

set channel [open $summary w]
puts $channel [format "%-8s %12s %14s %12s %14s" corner setup_wns setup_tns hold_wns hold_tns]

foreach corner $::env(CORNERS) {
  set setup_worst [worst_slack -max -scene $corner]
  set setup_total [total_negative_slack -max -scene $corner]
  set hold_worst  [worst_slack -min -scene $corner]
  set hold_total  [total_negative_slack -min -scene $corner]
  puts $channel [format "%-8s %12.2f %14.2f %12.2f %14.2f" \
    $corner $setup_worst $setup_total $hold_worst $hold_total]
}
close $channel

# Worst paths of each corner
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 5 >> $paths
  report_checks -path_delay min -scenes $corner -group_path_count 5 >> $paths
}

# Register-file write enables, whose checks come from the macro library that
# both corners share
set tile_enables [get_pins -quiet *u_tile/wen_in]
if {[llength $tile_enables] > 0} {
  foreach corner $::env(CORNERS) {
    report_checks -path_delay min_max -to $tile_enables -scenes $corner >> $paths
  }
}

# Signal nets without wires
set open_nets 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
set channel [open [file join $::env(REPORTS_DIR) open_nets.rpt] w]
puts $channel "signal_nets $signal_nets"
puts $channel "open_nets $open_nets"
close $channel
