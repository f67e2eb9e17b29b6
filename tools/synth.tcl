# =============================================================================
# synth.tcl : gatesyn synthesis of one top with timing reports
# =============================================================================
# Run as `gatesyn tools/synth.tcl` with these variables in the environment:
#   SYN_TOP      top module
#   SYN_LIST     file list (paths relative to the list)
#   SYN_SDC      constraints
#   SYN_OUT      result folder
#   SYN_PARAMS   NAME=VALUE parameters of the top (may be empty)
#   SYN_DEFINES  macros (may be empty)
#   SYN_LIBS     Liberty files, the standard cells first
#   SYN_LEFS     technology, cell and macro LEF files
#   SYN_DONT_USE cell patterns that are barred
#   SYN_THREADS  threads
#   SYN_PATHS    endpoints listed in the slack report
#   SYN_PIN_ENDPOINTS  endpoints read for the slack with pin loads alone
#   SYN_FIGURES  figures of the layout estimate (may be empty)
#   SYN_STAGES   folder for the inner stages that guide eqcheck (may be empty)
#   SYN_BLACKBOXES modules kept as boxes, for a proof cut at them (may be empty)

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top      $env(SYN_TOP)
set out      $env(SYN_OUT)
set list     $env(SYN_LIST)
set sdc      $env(SYN_SDC)
set threads  [env_or SYN_THREADS 4]
set paths    [env_or SYN_PATHS 40]
set pin_endpoints [env_or SYN_PIN_ENDPOINTS 5000]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
read_liberty -dont_use [env_or SYN_DONT_USE {}] $env(SYN_LIBS)
read_lef $env(SYN_LEFS)
set_thread_count $threads

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# Words of the file list: comments and blank lines are skipped, paths count
# from the folder of the list, and -F names a further list.
proc list_files {list} {
  set folder [file dirname $list]
  set channel [open $list]
  set files {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*|#.*} $line ""]]
    if {$line eq ""} {
      continue
    }
    set nested [regexp {^-[fF]\s+(\S+)$} $line -> line]
    if {[file pathtype $line] eq "relative"} {
      set line [file join $folder $line]
    }
    if {$nested} {
      lappend files {*}[list_files $line]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set options [list -top $top]
foreach define [env_or SYN_DEFINES {}] {
  lappend options -define $define
}
foreach param [env_or SYN_PARAMS {}] {
  lappend options -parameter $param
}
set blackboxes [env_or SYN_BLACKBOXES {}]
foreach module $blackboxes {
  lappend options -blackbox $module
}
if {[llength $blackboxes]} {
  lappend options -boxes_by_parameters
}
read_rtl {*}$options {*}[list_files $list]

read_sdc $sdc

# Figures of the layout estimate, as name and value pairs. With pin_trees the
# nets into many register and macro pins get their buffer trees here, so the
# path reports time them as layout will.
set figures [env_or SYN_FIGURES {}]
if {[llength $figures]} {
  set_layout_estimate -figures $figures
}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
set stages [env_or SYN_STAGES {}]
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}
write_netlist $out/netlist.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt

# Worst setup slack of every clock, over register and macro data pins and
# output ports. Outputs to the register file and the APB side belong to pclk
# where the design has both clocks, as in the constraints.
proc endpoint_slack {pins} {
  set worst 1e30
  set where ""
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
      set where [get_full_name $pin]
    }
  }
  return [list $worst $where]
}

set clock_names [lmap clock [all_clocks] {get_name $clock}]
set apb_outputs {}
set core_outputs {}
foreach port [all_outputs] {
  if {"pclk" in $clock_names && ("clk" ni $clock_names
      || [regexp {^(apb_.*|irq|regs_.*|cdc_regs_.*)} [get_name $port]])} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

set channel [open $out/clocks.txt w]
puts $channel "# clock period worst_slack endpoint"
foreach clock [all_clocks] {
  set name [get_name $clock]
  set pins [all_registers -clock $name -data_pins]
  if {$name eq "pclk"} {
    lappend pins {*}$apb_outputs
  } elseif {$name eq "clk"} {
    lappend pins {*}$core_outputs
  }
  lassign [endpoint_slack $pins] worst where
  puts $channel [format "%s %s %s %s" $name [get_property $clock period] $worst $where]
}
close $channel

# Worst endpoint of every unit instance. A unit is the first instance named
# u_* below the top, or below an eye.
proc unit_of {name} {
  set unit {}
  foreach part [split [lindex [split $name /] 0] .] {
    lappend unit $part
    if {[string match u_* $part] && ![string match u_eye $part]} {
      return [join $unit .]
    }
  }
  return "(top)"
}

set endpoints [concat [all_registers -data_pins] [all_outputs]]
array set unit_slack {}
array set unit_pin {}
array set unit_count {}
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  set unit [unit_of $name]
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
    set unit_pin($unit) $pin
  }
  if {$slack < 0} {
    incr unit_count($unit)
  } elseif {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
  }
}

# The same with pin loads alone, from the worst endpoints of that timing.
# Wires estimated from the die area are far too long inside a unit of a large
# flat design, so the two slacks bound the routed one from both sides.
report_checks -no_wires -path_count $pin_endpoints -format end > $out/endpoints_pins.txt
array set unit_pin_slack {}
array set unit_pin_end {}
set pin_floor 1e30
set channel [open $out/endpoints_pins.txt]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> name slack]} {
    continue
  }
  set pin_floor $slack
  set unit [unit_of $name]
  if {![info exists unit_pin_slack($unit)]} {
    set unit_pin_slack($unit) $slack
    set unit_pin_end($unit) $name
  }
}
close $channel

set channel [open $out/units.txt w]
puts $channel "# unit wire_slack pin_slack failing_endpoints endpoint pin_endpoint"
foreach unit [lsort [array names unit_slack]] {
  if {[info exists unit_pin_slack($unit)]} {
    set pin_slack [format "%.1f" $unit_pin_slack($unit)]
    set pin_end $unit_pin_end($unit)
  } else {
    set pin_slack [format ">%.1f" $pin_floor]
    set pin_end "-"
  }
  puts $channel [format "%s %.1f %s %d %s %s" $unit $unit_slack($unit) $pin_slack \
    $unit_count($unit) [get_full_name $unit_pin($unit)] $pin_end]
}
close $channel

# Worst path of each unit both ways, then the worst endpoints of the design
report_checks -path_count $paths -format end > $out/endpoints.txt
set channel [open $out/unit_paths.txt w]
close $channel
foreach unit [lsort [array names unit_slack]] {
  report_checks -to $unit_pin($unit) >> $out/unit_paths.txt
}
set channel [open $out/unit_paths_pins.txt w]
close $channel
foreach unit [lsort [array names unit_pin_end]] {
  report_checks -no_wires -to $unit_pin_end($unit) >> $out/unit_paths_pins.txt
}
report_estimate > $out/estimate.txt

puts "synth.tcl: reports written to $out"
