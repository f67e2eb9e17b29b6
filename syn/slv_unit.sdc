# =============================================================================
# slv_unit.sdc : clocks and port budgets of one unit built alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks (ps)
# -----------------------------------------------------------------------------
set core_period 2350
set apb_period  10000

# A unit port sits between two units, so it gets a quarter of the period on
# each side, which leaves room for the logic of the neighbour. The earliest
# change at a port is a neighbour's clock to output.
set port_share 0.25
set hold_share 0.05

set core_ports {}
set apb_ports  {}
set has_core   [llength [get_ports -quiet clk]]
set has_apb    [llength [get_ports -quiet pclk]]

if {$has_core} {
  create_clock -name clk -period $core_period [get_ports clk]
}
if {$has_apb} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
}
if {$has_core && $has_apb} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold  20 [all_clocks]

# -----------------------------------------------------------------------------
# Port domains
# -----------------------------------------------------------------------------
# In a unit with both clocks, the ports to and from the register file and the
# APB reset belong to pclk.
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_name $port]
  if {$name eq "clk" || $name eq "pclk"} {
    continue
  }
  if {!$has_core || ($has_apb && [regexp {^(presetn|pclk_.*|apb_.*|irq|regs_.*|cdc_regs_.*)$} $name])} {
    lappend apb_ports $port
  } else {
    lappend core_ports $port
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# A neighbour's registers hang on the same clock tree as the unit's own, so
# in layout the port delays count from the clock pin of one of the unit's
# registers, not from the ideal edge. Otherwise every input would need hold
# buffers worth the whole tree latency. Synthesis times ideal clocks, where
# the two are the same, and is not given the reference pin.
set port_reference [expr {[info exists ::env(PORT_REFERENCE_PIN)] && $::env(PORT_REFERENCE_PIN)}]

foreach {clock period ports} [list clk $core_period $core_ports pclk $apb_period $apb_ports] {
  set inputs    {}
  set outputs   {}
  set reference {}
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {$port_reference && [llength $ports]} {
    set clock_pins [all_registers -clock [get_clocks $clock] -clock_pins]
    if {[llength $clock_pins]} {
      set reference [list -reference_pin [lindex $clock_pins 0]]
    }
  }
  if {[llength $inputs]} {
    set_input_delay -max [expr {$port_share * $period}] -clock $clock {*}$reference $inputs
    set_input_delay -min [expr {$hold_share * $period}] -clock $clock {*}$reference $inputs
  }
  if {[llength $outputs]} {
    set_load 1.0 $outputs
    set_output_delay -max [expr {$port_share * $period}] -clock $clock {*}$reference $outputs
    set_output_delay -min [expr {$hold_share * $period}] -clock $clock {*}$reference $outputs
  }
}
