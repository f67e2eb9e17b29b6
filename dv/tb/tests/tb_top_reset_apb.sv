// =============================================================================
// tb_top_reset_apb.sv : APB reset mid-frame stops the engine after the frame
// =============================================================================

module tb_top_reset_apb #(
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
      .TEST_NAME      ("reset_apb"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  task automatic configure();
    tb_layer_t layer;
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0765_4321);
    layer = u_env.quad(
        pose_facing(
            2.2, 8.0, 0.0, 30.0, -20.0, -10.0
        ),
        1.5,
        1.2,
        150,
        100,
        95,
        FMT_RGBA8,
        1'b1,
        1'b0
    );
    u_env.write_layer(MAX_LAYERS - 1, layer);
    u_env.commit();
  endtask

  initial begin
    u_env.reset_all();
    configure();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);

    // The frame in production completes, and the next one shows background
    u_env.wait_line(60);
    u_env.apb_reset_then_access(4);
    u_env.u_apb.expect_read(REG_CTRL, 32'h0);
    u_env.u_apb.expect_read(REG_V_TOTAL, 32'h12C);
    u_env.wait_frames(1);
    u_env.wait_line(100);

    // Programmed again and enabled, production resumes
    configure();
    u_env.enable(1'b1);
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(4 * 256 * 256);
    u_env.finish();
  end

endmodule
