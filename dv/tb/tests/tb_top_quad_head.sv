// =============================================================================
// tb_top_quad_head.sv : head-locked quad under a moving head
// =============================================================================

module tb_top_quad_head #(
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
      .TEST_NAME      ("quad_head"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h1008_0402);

    // The head moves a lot, and the panel must not move with it
    layer = u_env.quad(pose_facing(1.2, -8.0, 5.0, 10.0, -25.0, 5.0), 0.9, 0.7, 200, 150, 2,
                       FMT_RGBA8, 1'b1, 1'b0);
    layer.head_locked = 1'b1;
    u_env.write_layer(2, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 10.0;
    u_env.u_pose.max_shift = 0.1;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
