// =============================================================================
// slv_sync_pulse_check.sv : pulse crossing assertions
// =============================================================================

module slv_sync_pulse_check (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_pulse
);

  a_source_known :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !$isunknown(src_pulse))
  else $error("%m: source pulse unknown");

  a_destination_known :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !$isunknown(dst_pulse))
  else $error("%m: destination pulse unknown");

endmodule

bind slv_sync_pulse slv_sync_pulse_check u_sync_pulse_check (
    .src_clk  (src_clk),
    .src_rst_n(src_rst_n),
    .src_pulse(src_pulse),
    .dst_clk  (dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_pulse(dst_pulse)
);
