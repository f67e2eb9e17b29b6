// =============================================================================
// tb_top_formats.sv : each texel format and alpha mode side by side
// =============================================================================

module tb_top_formats #(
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
      .TEST_NAME      ("formats"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  // Six panels in two rows: format by column, alpha mode by row
  initial begin
    tb_layer_t layer;
    int        n;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h2010_0804);
    n = 0;
    for (int row = 0; row < 2; row++) begin
      for (int column = 0; column < 3; column++) begin
        layer = u_env.quad(
            pose_facing(
                2.0, -28.0 + 28.0 * column, 14.0 - 28.0 * row, 10.0, -10.0, 5.0
            ),
            0.8,
            0.7,
            96 + 16 * n,
            80 + 8 * n,
            10 + n,
            column,
            row == 1 || column == 1,
            row == 1 && column != 1
        );
        u_env.write_layer(n, layer);
        n++;
      end
    end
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
