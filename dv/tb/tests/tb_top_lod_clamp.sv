// =============================================================================
// tb_top_lod_clamp.sv : magnified and minified panels at both ends of the chain
// =============================================================================

module tb_top_lod_clamp #(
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
      .TEST_NAME      ("lod_clamp"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  // A close panel at about seven pixels per texel pins each line for many
  // quads, and a far one with three levels clamps at its last level.
  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0040_2010);
    layer = u_env.quad(pose_facing(1.0, -15.0, 0.0, 10.0, 20.0, 0.0), 1.4, 1.2, 24, 20, 110,
                       FMT_RGBA8_SRGB);
    u_env.write_layer(0, layer);
    layer = u_env.quad(
        pose_facing(
            4.0, 25.0, 10.0, -20.0, 0.0, 30.0
        ),
        0.6,
        0.6,
        256,
        256,
        111,
        FMT_RGB10A2,
        1'b1,
        1'b1
    );
    layer.levels = 3;
    u_env.write_layer(1, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
