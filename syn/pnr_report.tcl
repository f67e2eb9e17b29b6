# =============================================================================
# pnr_report.tcl : slack per corner and unrouted nets of a routed unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set corners [sta::corners]
foreach corner $corners {
  read_spef -corner [$corner name] $::env(RESULTS_DIR)/6_final.spef
}

set channel [open $::env(REPORTS_DIR)/slack_by_corner.txt w]
puts $channel "# corner setup_ws hold_ws"
foreach corner $corners {
  set name [$corner name]
  set setup [worst_slack -max -corner $name]
  set hold  [worst_slack -min -corner $name]
  puts $channel [format "%s %.1f %.1f" $name $setup $hold]
}

# Total negative slack, on lines of their own after the worst slacks
foreach corner $corners {
  set name [$corner name]
  set setup [total_negative_slack -max -corner $name]
  set hold  [total_negative_slack -min -corner $name]
  puts $channel [format "tns %s %.1f %.1f" $name $setup $hold]
}
close $channel

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $::env(REPORTS_DIR)/slack_by_corner.txt a]
puts $channel "unrouted $unrouted"
close $channel
