// =============================================================================
// waivers.vlt : lint waivers, one reason each
// =============================================================================

`verilator_config

// Package constants serve every build, and a small build leaves some unread
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// A zero-latency delay is a plain wire and has no use for its clock and reset
lint_off -rule UNUSEDSIGNAL -file "*lib/slv_delay.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*lib/slv_delay.sv" -match "*'rst_n'*"

// The binner's free-running delays line data up beside its arithmetic, which
// carries no valid, so their own valid output is left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/slv_binner_*.sv" -match "*'out_valid'*"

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

// Units take the whole configuration, table entry or pixel tag and read only
// the fields that concern them
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_grid_fetch.sv" -match "*'cdc_grid_global'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_raygen.sv" -match "*'cdc_eye_global'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_stream_out.sv" -match "*'cdc_eye_global'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_stream_out.sv" -match "*'blend_out_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_stream_out.sv" -match "*'fetch_out_head_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_binner.sv" -match "*'read_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_binner.sv" -match "*'table_binner_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_texel_fetch.sv" -match "*'head_payload'*"

// SLVERR and DECERR both set RRESP[1], which alone marks a failed read
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_axi_read.sv" -match "*'axi_rresp'*"

// The grid fetch counts the four beats of a line and needs no RLAST, and its
// line count per row is sized for the widest display
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_grid_fetch.sv" -match "*'axi_grid_beat'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_grid_fetch.sv" -match "*'lines_per_row'*"

// Credits bound the skid and latency FIFOs, so their counts are not read; the
// skid full flag is read by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_texel_fetch.sv" -match "*'skid_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_texel_fetch.sv" -match "*'skid_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_texel_fetch.sv" -match "*'latency_count'*"

// Each over step passes on one layer fewer, so the last step's rest is empty
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_blend.sv" -match "*'rest_add'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_blend.sv" -match "*'layer'*"

// The stream's flight sampler takes whole pixel tags and reads only their
// frame, position and pass bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_stream_flight.sv" -match "*'raygen_flight_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_stream_flight.sv" -match "*'fetch_flight_tag'*"

// Requesters beyond LANES_PER_EYE have no request queue in the read master,
// so a smaller build leaves their request and queue bits unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_axi_read.sv" -match "*'unit_axi_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_axi_read.sv" -match "*'queue_push'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slv_axi_read.sv" -match "*'queue_pop'*"
