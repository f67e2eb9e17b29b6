// =============================================================================
// tb_top_limits.sv : register values at the ends of their ranges
// =============================================================================

module tb_top_limits #(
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
      .TEST_NAME      ("limits"),
      .WATCHDOG_CYCLES(600_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Window lengths
  // ---------------------------------------------------------------------------
  // The scoreboard checks where each window ends. Its length must lie between
  // POSE_WINDOW and POSE_WINDOW + j, j being the line starts from its first
  // cycle to the boundary, with the display's shorter line length for N_S.
  int window_cycles = 0;
  int window_back = 0;
  int windows_seen = 0;
  int window_run = 0;

  always @(negedge u_env.clk) begin
    if (u_env.pose_ready === 1'b1) begin
      window_run++;
    end else if (window_run > 0) begin
      windows_seen++;
      if (window_run < window_cycles || window_run > window_cycles + window_back)
        sb.error($sformatf(
                 "pose window of %0d cycles, expected %0d to %0d",
                 window_run,
                 window_cycles,
                 window_cycles + window_back
                 ));
      window_run = 0;
    end
  end

  initial begin
    tb_layer_t layer;
    int        short_line;
    int        window;
    int        lead_cycles;
    int        display_delay;
    int        wide_exponent;
    real       wide;
    bit        small_display;

    // Plusargs: pose window and lead, cycles from reset to the display's first
    // strobe, the wide quad's width as a power of two, and the small display
    if (!$value$plusargs("window=%d", window)) window = 1;
    if (!$value$plusargs("lead_cycles=%d", lead_cycles)) lead_cycles = 0;
    if (!$value$plusargs("display_delay=%d", display_delay)) display_delay = 0;
    if (!$value$plusargs("wide_exponent=%d", wide_exponent)) wide_exponent = 126;
    wide = 2.0 ** wide_exponent;

    small_display = $test$plusargs("small_display");

    u_env.reset_all();
    if (small_display) begin
      // Smallest display, one slice a frame, with a lead of two lines. The
      // next take point comes while the slice setup still runs, and every
      // slot of the frame passes before its pixels can be produced.
      u_env.set_display(32, 32, 36, 200, 2, lead_cycles, window);
    end else begin
      u_env.set_display(256, 256, 288, 276, 11, lead_cycles, window);
    end
    window_cycles = window;
    short_line = u_env.u_display.h_total * u_env.u_display.rate_den / u_env.u_display.rate_num;
    if (window > lead_cycles) window_back = (window - lead_cycles + short_line - 1) / short_line;
    u_env.set_optics();
    u_env.set_background(30'h0C03_0080);

    // Band of a quad across the whole view. At the default width of 2^126 m
    // the reciprocal of the width is below the smallest normal number.
    layer = u_env.quad(pose_facing(3.0, 0.0, -10.0, 0.0, 15.0, 5.0), wide, 0.8, 64, 32, 21);
    u_env.write_layer(0, layer);

    // LEVELS of 15, above the range of 1 to 13, with a bias that keeps the
    // chosen level below 13. The texture holds all fifteen levels.
    layer = u_env.quad(
        pose_facing(
            2.5, -12.0, 8.0, 10.0, -20.0, 0.0
        ),
        0.9,
        0.9,
        128,
        128,
        22,
        FMT_RGBA8,
        1'b1,
        1'b1
    );
    layer.levels = 15;
    layer.lod_bias = 6.5;
    layer.tex_base = u_env.add_texture(128, 128, 15, 22, FMT_RGBA8);
    u_env.write_layer(1, layer);

    // Natural chain and the largest bias, clamped at the last level
    layer = u_env.quad(pose_facing(2.0, 14.0, 6.0, -15.0, 10.0, 0.0), 0.7, 0.5, 64, 64, 23,
                       FMT_RGB10A2);
    layer.lod_bias = 7.9375;
    u_env.write_layer(2, layer);
    u_env.commit();

    repeat (display_delay) @(posedge u_env.clk);
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
    if (small_display) begin
      // ENABLE rises about 96 lines before slice 0's boundary, so that the
      // immediate take is sure to produce the next frame, and falls after
      // the take point at line 32, so that the frame taken there is the last
      u_env.start(100);
      u_env.wait_frames(2);
      u_env.wait_line(100);
      u_env.enable(1'b0);
      u_env.wait_frames(2);
      u_env.wait_line(4);
      u_env.check_counters();
      sb.check_accuracy(0);
    end else begin
      u_env.start();
      u_env.wait_frames(1);
      u_env.stop();
      u_env.check_counters();
      sb.check_accuracy(2 * 256 * 256);
    end
    if (windows_seen < (small_display ? 2 : 8))
      sb.error($sformatf("%0d pose windows opened", windows_seen));
    $display("tb_top_limits: %0d pose windows of %0d to %0d cycles", windows_seen, window_cycles,
             window_cycles + window_back);
    u_env.finish();
  end

endmodule
