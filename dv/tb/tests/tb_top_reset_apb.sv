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

  // Display of the registers' reset size, V_TOTAL, LEAD_LINES, LEAD_CYCLES
  // and POSE_WINDOW. Lines of 680 slots make the reset lead of two lines
  // long enough for the pixel pipeline.
  localparam int RESET_SIZE = 256;
  localparam int RESET_V_TOTAL = 300;
  localparam int RESET_LEAD_LINES = 2;
  localparam int RESET_POSE_WINDOW = 400;
  localparam int H_TOTAL = 680;

  bit enable_first;

  task automatic configure();
    tb_layer_t layer;
    if (enable_first)
      u_env.set_display(RESET_SIZE, RESET_SIZE, H_TOTAL, RESET_V_TOTAL, RESET_LEAD_LINES, 0,
                        RESET_POSE_WINDOW);
    else u_env.set_display();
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

  // ENABLE written in the first pclk cycle after presetn rises, with the
  // engine stopped. The immediate take finds the reset copy, so the first
  // frame shows background 0 at the reset size, and the frame after it comes
  // from the configuration that software commits during that frame.
  task automatic run_enable_first();
    configure();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.u_display.start(RESET_V_TOTAL - 40);
    u_env.u_pose.active = 1'b1;
    u_env.wait_line(RESET_V_TOTAL - 30);
    u_env.apb_reset(2);
    u_env.enable(1'b1);
    u_env.u_apb.expect_read(REG_CTRL, 32'h1);
    $display("FIGURE ENABLE written in the first pclk cycle after the APB reset, at line %0d",
             sb.display_line);

    u_env.wait_line(0);
    configure();
    u_env.wait_line(0);
    u_env.wait_line(RESET_SIZE / 2);
    u_env.enable(1'b0);
    u_env.wait_line(0);
    u_env.wait_line(4);
    u_env.check_counters();
    u_env.expect_counter(COUNT_UNDERFLOW_LEFT, 0, 0);
    u_env.expect_counter(COUNT_UNDERFLOW_RIGHT, 0, 0);
    sb.check_accuracy(4 * RESET_SIZE * RESET_SIZE);
    u_env.finish();
  endtask

  initial begin
    enable_first = $test$plusargs("enable_first");
    u_env.reset_all();
    if (enable_first) run_enable_first();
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
