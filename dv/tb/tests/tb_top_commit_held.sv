// =============================================================================
// tb_top_commit_held.sv : COMMIT during a take waits, then applies a frame later
// =============================================================================

module tb_top_commit_held #(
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
      .TEST_NAME      ("commit_held"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  localparam int LAYER = 3;

  tb_layer_t        panel;
  int               first;
  int               last;
  int               waited;
  logic      [31:0] value;

  initial begin
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0123_0456);
    panel = u_env.quad(pose_facing(2.0, -6.0, 4.0, 15.0, -10.0, 5.0), 1.5, 1.1, 150, 110, 40);
    u_env.write_layer(LAYER, panel);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);

    // Where the take of the next frame is busy, seen from the APB side
    u_env.measure_take(first, last);

    // A moved panel and a new background, committed in the middle of the
    // following take. The frame of that take keeps the old copy.
    panel.pose = pose_facing(1.8, 5.0, -3.0, -10.0, 20.0, -5.0);
    u_env.write_layer(LAYER, panel);
    u_env.set_background(30'h0301_0A05);
    u_env.wait_after_take_point((first + last) / 2 - 2);
    u_env.u_apb.longest_wait = 0;
    u_env.commit();
    waited = u_env.u_apb.longest_wait;
    $display("FIGURE COMMIT during the take held for %0d pclk cycles", waited);
    if (waited == 0) sb.error("COMMIT in the middle of a take completed without waiting");
    u_env.u_apb.read(REG_STATUS, value);
    if (value[2]) sb.error("TAKE_BUSY still set after the held COMMIT");

    // The frame after it shows the new copy
    u_env.wait_frames(2);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(3 * 256 * 256);
    u_env.finish();
  end

endmodule
