// =============================================================================
// tb_top_enable_toggle.sv : ENABLE falling and rising in the middle of frames
// =============================================================================

module tb_top_enable_toggle #(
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
      .TEST_NAME      ("enable_toggle"),
      .WATCHDOG_CYCLES(800_000)
  ) u_env ();

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0040_2010);
    layer = u_env.quad(pose_facing(2.3, 2.0, -5.0, -15.0, 20.0, 12.0), 1.5, 1.2, 120, 100, 70,
                       FMT_RGB10A2);
    u_env.write_layer(0, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);

    // Low and high again before the take point: the next frame is taken
    u_env.wait_line(60);
    u_env.enable(1'b0);
    u_env.wait_line(120);
    u_env.enable(1'b1);

    // Low just after the take point: the frame already taken is produced
    // in full, then the engine stops and later slots get the background
    u_env.wait_line(u_env.height + 4);
    u_env.enable(1'b0);
    u_env.wait_frames(2);
    u_env.u_apb.expect_read(REG_STATUS, 32'h1, 32'h3);

    // High while stopped: an immediate take, the next frame is produced
    u_env.wait_line(60);
    u_env.enable(1'b1);
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(4 * 256 * 256);
    u_env.finish();
  end

endmodule
