// =============================================================================
// tb_top_grid_errors.sv : read errors on grid rows are counted once each
// =============================================================================

module tb_top_grid_errors #(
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
      .TEST_NAME      ("grid_errors"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  logic [31:0] status;

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0111_1111);
    for (int k = 0; k < 2; k++) begin
      layer = u_env.quad(
          pose_facing(
              2.0, 12.0 * k - 6.0, 0.0, 10.0, 10.0, 0.0
          ),
          1.2,
          1.2,
          128,
          128,
          100 + k,
          FMT_RGBA8,
          k == 1,
          1'b0
      );
      u_env.write_layer(k, layer);
    end
    u_env.commit();
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;

    // Failed grid rows make rays differ, so only the stream structure is
    // checked in the frame with errors.
    u_env.u_mem.error_percent = 30;
    u_env.u_mem.error_on_grid = 1'b1;
    u_env.u_mem.error_on_texels = 1'b0;
    sb.compare_pixels = 1'b0;
    sb.compare_samples = 1'b0;
    u_env.start();
    u_env.wait_line(20);
    u_env.wait_line(120);

    // Clean memory from the take point on: the next frame must be exact
    u_env.wait_line(250);
    u_env.u_mem.error_percent = 0;
    u_env.wait_line(0);
    sb.compare_pixels  = 1'b1;
    sb.compare_samples = 1'b1;
    u_env.stop();
    u_env.u_apb.read(REG_IRQ_STATUS, status);
    if (!status[IRQ_AXI_ERROR]) sb.error("AXI_ERROR not raised");

    $display("FIGURE reads with errors %0d, stray beats %0d", sb.expect_axi_errors,
             sb.expect_protocol_errors);
    if (sb.expect_axi_errors == 0) sb.error("no read error was injected");
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
