# ============================================================================
# kay_syn.tcl
# gatesyn script for kay_inr on ASAP7
# ============================================================================
# Run as: gatesyn tools/kay_syn.tcl
# Settings come from the environment, as tools/flow.mk exports them:
#   SYN_TOP SYN_FILELIST SYN_PARAMS SYN_DEFINES SYN_SDC SYN_OUT
#   SYN_LIBS SYN_LEFS SYN_DONT_USE SYN_THREADS SYN_BLACKBOX SYN_REFERENCE

proc setting {name {fallback ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $fallback
}

set top       [setting SYN_TOP kay_inr]
set file_list [setting SYN_FILELIST]
set out_dir   [setting SYN_OUT]
file mkdir $out_dir

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Standard cells first, so that their picoseconds are the unit of the run.

foreach lib [setting SYN_LIBS] {
  read_liberty $lib
}
foreach lef [setting SYN_LEFS] {
  read_lef $lef
}
set_dont_use [setting SYN_DONT_USE]
set_thread_count [setting SYN_THREADS 1]

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# The file list holds +incdir+ lines and source paths, relative to the
# repository root, which is the working folder of the run.

set sources  {}
set includes {}
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
  set line [string trim [regsub {//.*$|#.*$} $line ""]]
  if {$line eq ""} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {
        lappend includes $dir
      }
    }
  } else {
    lappend sources $line
  }
}
close $channel

set read_words [list -top $top]
foreach dir $includes {
  lappend read_words -include $dir
}
foreach define [setting SYN_DEFINES] {
  lappend read_words -define $define
}
foreach param [setting SYN_PARAMS] {
  lappend read_words -parameter $param
}
foreach module [setting SYN_BLACKBOX] {
  lappend read_words -blackbox $module
}
read_rtl {*}$read_words {*}$sources

# Stored values keep their polarity, so that the equivalence check can pair
# registers of the netlist with those of the RTL.
set_design_rules -same_polarity
set_reset_inputs rst_n

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

read_sdc [setting SYN_SDC]
synthesize -stages $out_dir/stages

write_netlist $out_dir/$top.v
if {[setting SYN_REFERENCE 0]} {
  write_reference -findings $out_dir/reference.findings $out_dir/reference.v
}

report_results               > $out_dir/results.txt
report_cell_usage -flat      > $out_dir/cells.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_estimate              > $out_dir/estimate.txt
report_memories              > $out_dir/memories.txt
