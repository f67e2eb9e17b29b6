# =============================================================================
# slv_top.sdc : clocks and port delays of the compositor
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks (ps)
# -----------------------------------------------------------------------------
set core_period 2350
set apb_period  10000

create_clock -name clk  -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period  [get_ports pclk]

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# -----------------------------------------------------------------------------
# External delays
# -----------------------------------------------------------------------------
# The SoC's logic on each side of a port may take 30% of the period. For
# hold, the SoC's path from its register to an input takes at least 5% of the
# period, and its path from an output to its register is at least 5% of the
# period longer than that register's hold time. The block's registers meet
# hold with that and nothing more, and the SoC must meet both figures.
set external_share 0.30
set external_hold  0.05

# -----------------------------------------------------------------------------
# Clock crossing
# -----------------------------------------------------------------------------
# The two domains meet only through the synchronizer wrappers and the
# four-phase handshakes. Handshake data is sampled about two core cycles
# after its request reaches a synchronizer, so every path between the clocks
# must settle within one core period, whatever the clock tree latency. Hold
# is not checked across, because the clocks have no phase relation.
set_max_delay -ignore_clock_latency -from [get_clocks clk]  -to [get_clocks pclk] $core_period
set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]  $core_period
set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]

# -----------------------------------------------------------------------------
# Core ports
# -----------------------------------------------------------------------------
set core_inputs [get_ports {pose_valid pose_data* disp_line_start disp_line_index* \
                            axi_arready axi_rid* axi_rdata* axi_rresp* axi_rlast axi_rvalid \
                            left_tready right_tready}]
set core_outputs [get_ports {pose_ready axi_arid* axi_araddr* axi_arlen* axi_arsize* axi_arburst* \
                             axi_arlock axi_arcache* axi_arprot* axi_arqos* axi_arvalid axi_rready \
                             left_tdata* left_tvalid left_tuser left_tlast \
                             right_tdata* right_tvalid right_tuser right_tlast}]

set_input_delay  -max [expr {$external_share * $core_period}] -clock clk $core_inputs
set_input_delay  -min [expr {$external_hold * $core_period}] -clock clk $core_inputs
set_output_delay -max [expr {$external_share * $core_period}] -clock clk $core_outputs
set_output_delay -min [expr {$external_hold * $core_period}] -clock clk $core_outputs

# -----------------------------------------------------------------------------
# APB ports
# -----------------------------------------------------------------------------
set apb_inputs  [get_ports {apb_paddr* apb_psel apb_penable apb_pwrite apb_pwdata* apb_pstrb* apb_pprot*}]
set apb_outputs [get_ports {apb_prdata* apb_pready apb_pslverr irq}]

set_input_delay  -max [expr {$external_share * $apb_period}] -clock pclk $apb_inputs
set_input_delay  -min [expr {$external_hold * $apb_period}] -clock pclk $apb_inputs
set_output_delay -max [expr {$external_share * $apb_period}] -clock pclk $apb_outputs
set_output_delay -min [expr {$external_hold * $apb_period}] -clock pclk $apb_outputs

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# Each reset is asserted asynchronously and released synchronously to its own
# clock by the SoC's reset controller, so its release is timed like an input.
# It reaches the other clock's registers only through a synchronizer.
set_input_delay -max [expr {$external_share * $core_period}] -clock clk  [get_ports rst_n]
set_input_delay -min [expr {$external_hold * $core_period}] -clock clk  [get_ports rst_n]
set_input_delay -max [expr {$external_share * $apb_period}]  -clock pclk [get_ports presetn]
set_input_delay -min [expr {$external_hold * $apb_period}]  -clock pclk [get_ports presetn]
set_false_path -from [get_ports presetn] -to [get_clocks clk]
set_false_path -from [get_ports rst_n] -to [get_clocks pclk]
