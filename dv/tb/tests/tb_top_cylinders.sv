// =============================================================================
// tb_top_cylinders.sv : cylinders across the seam, from inside off axis and from outside
// =============================================================================

module tb_top_cylinders #(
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
      .TEST_NAME      ("cylinders"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  // A wall of nearly 2 pi turned so that its seam faces the viewer, who
  // sits off its axis, and a small drum seen from outside its radius
  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0080_4020);
    layer = u_env.cylinder(
        pose_axis_angle(
            0.0, 1.0, 0.0, PI + 0.2, 0.3, -0.1, 0.25
        ),
        1.5,
        6.2,
        6.2,
        1024,
        160,
        140,
        FMT_RGBA8_SRGB
    );
    u_env.write_layer(0, layer);
    layer = u_env.cylinder(
        pose_axis_angle(
            0.2, 1.0, 0.1, 0.7, 0.4, 0.2, -2.2
        ),
        0.35,
        4.0,
        1.4,
        256,
        200,
        141,
        FMT_RGBA8,
        1'b1,
        1'b0
    );
    u_env.write_layer(1, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 3.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
