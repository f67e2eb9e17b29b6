// =============================================================================
// tb_top_blend4.sv : four overlapping quads blended back to front
// =============================================================================

module tb_top_blend4 #(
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
      .TEST_NAME      ("blend4"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0000_8020);

    // Indices out of depth order, so priority and not distance decides
    for (int k = 0; k < 4; k++) begin
      layer = u_env.quad(
          pose_facing(
              2.4 - 0.3 * k, -6.0 + 4.0 * k, 4.0 - 3.0 * k, 12.0 * k, -8.0, 4.0 * k
          ),
          1.4,
          1.1,
          120 + 24 * k,
          100 + 12 * k,
          20 + k,
          k % 3,
          k != 0,
          k == 2
      );
      u_env.write_layer(3 * k + 1, layer);
    end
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
