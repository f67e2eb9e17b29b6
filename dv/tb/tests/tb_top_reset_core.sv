// =============================================================================
// tb_top_reset_core.sv : core reset mid-frame, resuming at a later frame
// =============================================================================

module tb_top_reset_core #(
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
      .TEST_NAME      ("reset_core"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  initial begin
    tb_layer_t layer;
    tb_layer_t torn;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0123_4567);
    layer = u_env.quad(
        pose_facing(
            2.0, -5.0, 5.0, -20.0, 30.0, 15.0
        ),
        1.4,
        1.0,
        180,
        130,
        90,
        FMT_RGB10A2,
        1'b1,
        1'b1
    );
    u_env.write_layer(5, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);

    // Half of a new layer written but not committed, then the core reset
    torn = u_env.quad(pose_facing(1.2, 0.0, 0.0, 0.0, 0.0, 0.0), 2.0, 2.0, 64, 64, 91);
    u_env.u_apb.write(REG_LAYER_BASE + LAYER_STRIDE * 6 + 32, real_to_fp32(2.0));
    u_env.u_apb.write(REG_LAYER_BASE + LAYER_STRIDE * 6, 32'h0001_0019);
    u_env.wait_line(100);

    // APB write and reads, a pose offer and both streams' TREADY in the
    // first cycle after the reset
    u_env.core_reset_then_access(300);
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
