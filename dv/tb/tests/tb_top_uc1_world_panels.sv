// =============================================================================
// tb_top_uc1_world_panels.sv : random tilted world-locked quads under random poses
// =============================================================================

module tb_top_uc1_world_panels #(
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
      .TEST_NAME      ("uc1_world_panels"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  initial begin
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'($urandom));
    for (int n = 0; n < 4; n++)
    u_env.write_layer(n * (MAX_LAYERS / 4) + int'($urandom % (MAX_LAYERS / 4)), u_env.random_quad(
                      30 + n));
    u_env.commit();
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
