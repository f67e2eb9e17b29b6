// =============================================================================
// tb_top_read_wdata.sv : counter reads with PWDATA changing while waiting
// =============================================================================

module tb_top_read_wdata #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("read_wdata"),
      .WATCHDOG_CYCLES(100_000)
  ) u_env ();

  localparam logic [31:0] STATUS_CORE_READY = 32'h1;

  // Engine stopped, so every counter reads zero after its value has crossed
  initial begin
    logic [31:0] value;
    int          waited;
    int          longest;
    bit          aborted;

    u_env.reset_all();
    do u_env.u_apb.read(REG_STATUS, value); while (!(value & STATUS_CORE_READY));

    longest = 0;
    for (int k = 0; k < COUNTERS; k++) begin
      u_env.u_apb.timed_read(REG_COUNTER_BASE + 4 * k, value, waited, aborted);
      $display("FIGURE counter %0d read 0x%08h after %0d wait states", k, value, waited);
      if (aborted) sb.error($sformatf("read of counter %0d did not complete", k));
      if (value !== 32'h0) sb.error($sformatf("counter %0d read 0x%08h, expected 0", k, value));
      if (waited > longest) longest = waited;
    end
    $display("FIGURE PWDATA changed in %0d wait states of reads, longest read waited %0d",
             u_env.u_apb.read_wdata_changes, longest);
    if (u_env.u_apb.read_wdata_changes == 0)
      sb.error("no read had a wait state, so PWDATA never changed during one");
    u_env.finish();
  end

endmodule
