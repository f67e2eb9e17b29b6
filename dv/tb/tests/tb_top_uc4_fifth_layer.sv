// =============================================================================
// tb_top_uc4_fifth_layer.sv : a fifth overlapping layer drops the lowest
// =============================================================================

module tb_top_uc4_fifth_layer #(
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
      .TEST_NAME      ("uc4_fifth_layer"),
      .WATCHDOG_CYCLES(500_000)
  ) u_env ();

  // Five translucent panels over the centre of the view. Where all five
  // cover a cell the lowest index must be dropped, counted and not shown.
  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0200_8020);
    for (int k = 0; k < 5; k++) begin
      layer = u_env.quad(
          pose_facing(
              2.0 + 0.1 * k, 2.0 * k - 4.0, 3.0 - k, 4.0 * k, -5.0, 2.0 * k
          ),
          1.6,
          1.4,
          100 + 20 * k,
          90 + 10 * k,
          70 + k,
          k % 3,
          1'b1,
          k == 1
      );
      u_env.write_layer((k == 0) ? 1 : k + 2, layer);
    end
    u_env.commit();
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    $display("FIGURE drops expected left %0d to %0d, right %0d to %0d", sb.expect_drops_low[0],
             sb.expect_drops_high[0], sb.expect_drops_low[1], sb.expect_drops_high[1]);
    if (sb.expect_drops_low[0] == 0) sb.error("the scene drops nothing");
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
