// =============================================================================
// tb_top_cylinder_rim.sv : wall around the viewer seen from above its rim
// =============================================================================

module tb_top_cylinder_rim #(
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
      .TEST_NAME      ("cylinder_rim"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  // A head-locked wall of 3 radians and 0.8 m height, radius 2 m, with the
  // eyes 0.7 m off its axis and 1.972 m above its rim. Seen from above, the
  // rim bulges upward between the corner rays of cell (5, 6) of the left
  // eye. Its corner rays pass 9 mm above the rim while eight pixel centres
  // of its bottom row hit the wall, which must therefore be listed there.
  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0100_4010);
    layer = u_env.cylinder(
        pose_axis_angle(
            0.0, 1.0, 0.0, 0.0, 0.7, -2.372, 0.0
        ),
        2.0,
        3.0,
        7.5,
        512,
        128,
        501,
        FMT_RGBA8
    );
    layer.head_locked = 1'b1;
    u_env.write_layer(0, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
