# =============================================================================
# pnr_report.tcl : worst setup and hold slack of the routed unit per corner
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
close $channel
