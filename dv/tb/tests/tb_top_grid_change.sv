// =============================================================================
// tb_top_grid_change.sv : a commit that moves the distortion grids between frames
// =============================================================================

module tb_top_grid_change #(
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
      .TEST_NAME      ("grid_change"),
      .WATCHDOG_CYCLES(600_000)
  ) u_env ();

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0201_0080);
    layer = u_env.quad(pose_facing(1.6, 0.0, 5.0, 0.0, 30.0, 0.0), 2.0, 1.5, 200, 160, 120,
                       FMT_RGBA8, 1'b1, 1'b0);
    u_env.write_layer(3, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);

    // A narrower lens at new bases, taken at the next take point
    u_env.wait_line(100);
    u_env.set_grids(42.0, 0.25, 40'h4_0000);
    u_env.commit();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(4 * 256 * 256);
    u_env.finish();
  end

endmodule
