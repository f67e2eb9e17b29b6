// =============================================================================
// tb_top_quad_world.sv : one tilted world-locked quad end to end
// =============================================================================

module tb_top_quad_world #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920,
    parameter int V_TOTAL       = 276
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("quad_world"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display(256, 256, 288, V_TOTAL);
    u_env.set_optics();
    u_env.set_background(30'h0804_0201);
    layer = u_env.quad(pose_facing(2.0, 6.0, -4.0, 20.0, 15.0, 10.0), 1.6, 1.2, 160, 120, 1);
    u_env.write_layer(0, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
