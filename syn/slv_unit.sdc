# =============================================================================
# slv_unit.sdc : clocks and port budgets of one unit built alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks (ps)
# -----------------------------------------------------------------------------
set core_period 2350
set apb_period  10000

set has_core [llength [get_ports -quiet clk]]
set has_apb  [llength [get_ports -quiet pclk]]

if {$has_core} {
  create_clock -name clk -period $core_period [get_ports clk]
}
if {$has_apb} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
}

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold  20 [all_clocks]

# -----------------------------------------------------------------------------
# Clock crossing
# -----------------------------------------------------------------------------
# Data between the two clocks is held by a handshake and sampled about two
# core cycles after its request reaches a synchronizer, so every path between
# them must settle within one core period, whatever the clock tree latency.
# Hold is not checked across, because the clocks have no phase relation.
if {$has_core && $has_apb} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk]  -to [get_clocks pclk] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]  $core_period
  set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
}

# Each reset is released synchronously to its own clock and reaches the other
# clock's registers only through a synchronizer.
if {$has_core && $has_apb} {
  set_false_path -from [get_ports presetn] -to [get_clocks clk]
  set_false_path -from [get_ports rst_n] -to [get_clocks pclk]
}

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A path from a register of one unit to a register of its neighbour is split
# at the border: the sender's path from its register to the port may take the
# border's share of the period, and the receiver's path from the port to its
# register the rest, so the two always add up to one period. Units register
# their outputs, so by default the sender gets a quarter and the receiver
# three quarters.
set default_share 0.25

# Borders with another share, as sender port pattern, receiver port pattern
# and sender share. A unit with a path from an input straight to an output
# gets the difference between the share of its output's border and that of
# its input's border for that path, so the border after such a path has the
# larger share.
set border_shares {
  fetch_out_head_*           fetch_out_head_*           0.34
  out_fetch_ready            out_fetch_ready            0.60
  fetch_raygen_credit        fetch_raygen_credit        0.30
  grid_raygen_corner         grid_raygen_corner         0.40
  grid_binner_corner         grid_binner_corner         0.40
  binner_grid_*              binner_grid_*              0.40
  raygen_grid_*              raygen_grid_*              0.45
  raygen_binner_*            raygen_binner_*            0.45
  out_raygen_slot            out_raygen_slot            0.45
  lane_table_*               unit_table_*               0.45
  binner_table_*             unit_table_*               0.45
  frame_cdc_take_req         frame_cdc_take_req         0.40
  cdc_regs_count_ack         cdc_regs_count_ack         0.45
  regs_cdc_*                 regs_cdc_*                 0.05
}

# The block's own ports, in the units that carry them, have the external
# delays of slv_top.sdc.
set block_share 0.30
set block_ports {^(rst_n|presetn|pose_(valid|ready|data)|disp_line_(start|index)|axi_(ar(id|addr|len|size|burst|lock|cache|prot|qos|valid|ready)|r(id|data|resp|last|valid|ready))|axis_t(data|valid|user|last|ready)|apb_p[a-z]+|irq)$}

# Hold at a border is split at the sender's clock-to-output delay. A sender
# guarantees that its outputs change no earlier than border_hold after its
# clock edge (output minimum delay -border_hold), and a receiver assumes
# exactly that (input minimum delay +border_hold), so the two sides compose
# whichever units meet. border_hold (ps) is a little under the fastest
# clock-to-output of the unit flops at BC, 32 ps for DFFHQNx1. The block's
# own ports keep the minimum delays of slv_top.sdc.
set border_hold 25.0
set block_hold_share  0.05

# In a unit with both clocks, the ports to and from the register file and the
# APB reset belong to pclk.
set apb_ports {^(presetn|pclk_.*|apb_.*|irq|regs_.*|cdc_regs_.*)$}

proc border_share {name direction} {
  global border_shares default_share
  foreach {sender receiver share} $border_shares {
    set pattern [expr {$direction eq "output" ? $sender : $receiver}]
    if {[string match $pattern $name]} {
      return $share
    }
  }
  return $default_share
}

# Port delays in groups of one clock, direction and delay
set groups [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_name $port]
  if {$name eq "clk" || $name eq "pclk"} {
    continue
  }
  regsub {\[[0-9]+\]$} $name "" base
  if {!$has_core || ($has_apb && [regexp $apb_ports $base])} {
    set clock pclk
    set period $apb_period
  } else {
    set clock clk
    set period $core_period
  }
  set direction [get_property $port direction]
  if {[regexp $block_ports $base]} {
    set external $block_share
    set minimum [format %.1f [expr {$block_hold_share * $period}]]
  } elseif {$direction eq "input"} {
    set external [border_share $base input]
    set minimum [format %.1f $border_hold]
  } else {
    set external [expr {1.0 - [border_share $base output]}]
    set minimum [format %.1f [expr {-$border_hold}]]
  }
  set delay [format %.1f [expr {$external * $period}]]
  dict lappend groups [list $clock $direction $delay $minimum] $port
}

# A neighbour's registers hang on the same clock tree as the unit's own, so
# in layout the port delays count from the clock pin of one of the unit's
# registers, not from the ideal edge. Otherwise every input would need hold
# buffers worth the whole tree latency. Synthesis times ideal clocks, where
# the two are the same, and is not given the reference pin.
set port_reference [expr {[info exists ::env(PORT_REFERENCE_PIN)] && $::env(PORT_REFERENCE_PIN)}]
set reference [dict create clk {} pclk {}]
if {$port_reference} {
  foreach clock [dict keys $reference] {
    if {[llength [get_clocks -quiet $clock]]} {
      set clock_pins [all_registers -clock [get_clocks $clock] -clock_pins]
      if {[llength $clock_pins]} {
        dict set reference $clock [list -reference_pin [lindex $clock_pins 0]]
      }
    }
  }
}

dict for {key ports} $groups {
  lassign $key clock direction delay minimum
  set options [concat [list -clock $clock] [dict get $reference $clock]]
  if {$direction eq "input"} {
    set_input_delay -max $delay {*}$options $ports
    set_input_delay -min $minimum {*}$options $ports
  } else {
    set_load 1.0 $ports
    set_output_delay -max $delay {*}$options $ports
    set_output_delay -min $minimum {*}$options $ports
  }
}
