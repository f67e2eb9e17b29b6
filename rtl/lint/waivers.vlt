// =============================================================================
// waivers.vlt : lint waivers, one reason each
// =============================================================================

`verilator_config

// Package constants serve every build, and a small build leaves some unread
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// A zero-latency delay is a plain wire and has no use for its clock and reset
lint_off -rule UNUSEDSIGNAL -file "*lib/slv_delay.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*lib/slv_delay.sv" -match "*'rst_n'*"

// Bound assertions read each reset in disable iff, which counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*presetn'*"

// Lanes run in lockstep, so only lane 0 passes its valid and tag onward
lint_off -rule UNUSEDSIGNAL -file "*slv_eye.sv" -match "*'lane_fetch_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*slv_eye.sv" -match "*'lane_fetch_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*slv_eye.sv" -match "*'filter_blend_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*slv_eye.sv" -match "*'filter_blend_tag'*"

// Setup register indexes are sized for 16 layers, and a smaller register file
// leaves their top bit unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_setup.sv" -match "*'read_b_index_s1'*"

// The texel fetch checker takes the whole pixel tag and reads only the fields
// that its properties name
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/slv_texel_fetch_check.sv" -match "*'lane_fetch_tag'*"

// -----------------------------------------------------------------------------
// Unit frames
// -----------------------------------------------------------------------------
// A port-only frame reads none of its inputs or parameters. Each pair below is
// removed when its unit is written.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_frame_ctrl.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_frame_ctrl.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_grid_fetch.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_grid_fetch.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_axi_read.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_axi_read.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_binner.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_binner.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_raygen.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_raygen.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_lane.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_lane.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_texel_fetch.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_texel_fetch.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_blend.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_blend.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_stream_out.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/slv_stream_out.sv"
