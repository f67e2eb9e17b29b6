// =============================================================================
// tb_top_late_pose.sv : late poses hold the previous pose and are counted
// =============================================================================

module tb_top_late_pose #(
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
      .TEST_NAME      ("late_pose"),
      .WATCHDOG_CYCLES(500_000)
  ) u_env ();

  logic [31:0] status;

  initial begin
    tb_layer_t layer;
    u_env.reset_all();

    // A window that opens before its line start, and one that opens after
    u_env.set_display(256, 256, 288, 276, 11, 100, 400);
    u_env.set_optics();
    u_env.set_background(30'h0300_C030);
    layer = u_env.quad(pose_facing(1.5, 3.0, -2.0, 15.0, 25.0, 0.0), 1.5, 1.5, 140, 140, 80,
                       FMT_RGBA8_SRGB);
    u_env.write_layer(0, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 6.0;
    u_env.u_pose.max_shift = 0.05;
    u_env.start();
    u_env.wait_frames(1);

    // Three late windows, each answered just after it closes
    u_env.wait_line(8);
    u_env.u_pose.late_windows = 3;
    u_env.wait_line(110);
    if (u_env.u_pose.late_windows != 0) sb.error("the pose source saw fewer windows than asked");
    u_env.u_apb.read(REG_IRQ_STATUS, status);
    if (!status[IRQ_LATE_POSE]) sb.error("LATE_POSE not raised");
    u_env.stop();
    $display("FIGURE late poses expected %0d", sb.expect_late_poses);
    if (sb.expect_late_poses < 3) sb.error("fewer late boundaries than windows skipped");
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
