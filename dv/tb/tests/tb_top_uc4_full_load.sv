// =============================================================================
// tb_top_uc4_full_load.sv : sixteen layers per eye under slow memory
// =============================================================================

module tb_top_uc4_full_load #(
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
      .TEST_NAME      ("uc4_full_load"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  // Four groups of four stacked panels, one group per quadrant, with a gap
  // of more than a cell between groups so that no cell lists five.
  initial begin
    tb_layer_t layer;
    int        n;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0040_1004);
    n = 0;
    for (int group = 0; group < 4; group++) begin
      for (int k = 0; k < MAX_LAYERS / 4; k++) begin
        layer = u_env.quad(
            pose_facing(
                2.0 + 0.08 * k,
                (group % 2) ? 30.0 : -30.0,
                (group / 2) ? 28.0 : -28.0,
                6.0 * k - 9.0,
                5.0 * k - 7.0,
                3.0 * k
            ),
            1.25 - 0.05 * k,
            1.2 - 0.05 * k,
            128 + 32 * (k % 2),
            128 + 16 * (group % 3),
            50 + n,
            n % 3,
            k != 0,
            k == 3
        );
        u_env.write_layer(n, layer);
        n++;
      end
    end
    u_env.commit();
    u_env.u_mem.latency_min = 100;
    u_env.u_mem.latency_max = 425;
    u_env.u_mem.ar_stall_percent = 20;
    u_env.u_mem.r_gap_percent = 10;
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    if (sb.expect_drops_high[0] + sb.expect_drops_high[1] != 0)
      sb.error("the scene itself lists more than four layers in some cell");
    $display("FIGURE read backpressure: AR ready withheld 20%% of cycles, R idle 10%% of cycles");
    u_env.check_counters();
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0)
      sb.error($sformatf(
               "%0d underflow cycles, target 0", sb.underflow_cycles[0] + sb.underflow_cycles[1]));
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
