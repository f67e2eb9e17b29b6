// =============================================================================
// tb_top_full_frame.sv : one 1920 x 1920 frame per eye
// =============================================================================

module tb_top_full_frame #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  // Display timing of the design point
  localparam int WIDTH = 1920;
  localparam int HEIGHT = 1920;
  localparam int H_TOTAL = 2000;
  localparam int V_TOTAL = 1950;

  // Two lines less 343 cycles puts the boundary 4,500 cycles ahead of the
  // slice's first slot, the lead that the pose-to-pixel budget assumes.
  localparam int LEAD_LINES = 2;
  localparam int LEAD_CYCLES = 343;
  localparam int POSE_WINDOW = 500;

  // Level-0 texels per metre at one metre that give about 0.9 texel per
  // pixel at the lens centre (tangent step 2 tan(50 deg) / 1920 per pixel)
  localparam real TEXELS_PER_METRE = 725.0;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("full_frame"),
      .WATCHDOG_CYCLES(6_000_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // Every fifth slice prints where the long run is
  always @(posedge u_env.clk) begin
    if (u_env.disp_line_start === 1'b1 && int'(u_env.disp_line_index) % 160 == 0 &&
        int'(u_env.disp_line_index) < HEIGHT) begin
      $display("PROGRESS frame %0d row %0d: cycle %0d, %0d pixels checked, underflow cycles %0d",
               u_env.line_frame, u_env.disp_line_index, sb.cycle, sb.pixels_checked,
               sb.underflow_cycles[0] + sb.underflow_cycles[1]);
      $fflush();
    end
  end

  // The scoreboard keeps a frame's row pairs until the frame ends, which at
  // full size outgrows the machine's memory. Each row pair is released once
  // the display has passed it, and a late lane sample rebuilds it.
  always @(posedge u_env.clk) begin
    longint key;
    if (u_env.disp_line_start === 1'b1 && int'(u_env.disp_line_index) >= 4 &&
        int'(u_env.disp_line_index) <= HEIGHT + 2 && u_env.disp_line_index[0] == 1'b0) begin
      for (int e = 0; e < EYES; e++) begin
        key = (longint'(u_env.line_frame) * 2 + e) * 4096 + int'(u_env.disp_line_index) - 4;
        if (sb.rowpair.exists(key)) sb.rowpair.delete(key);
      end
    end
  end

  // Underflow cycles, each at the slot on the display when the count moves
  int underflow_seen[EYES] = '{0, 0};

  always @(posedge u_env.clk) begin
    for (int e = 0; e < EYES; e++) begin
      if (sb.underflow_cycles[e] != underflow_seen[e]) begin
        underflow_seen[e] = sb.underflow_cycles[e];
        if (underflow_seen[e] <= 20)
          $display(
              "UNDERFLOW eye %0d near pixel (%0d, %0d) at cycle %0d",
              e,
              u_env.slot_col,
              u_env.slot_row,
              sb.cycle
          );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // An opaque wall behind everything covers both eyes, and a translucent
  // panel covers about half the width of each, so the scene costs about
  // three full-width layer-eyes at the densest rows.
  initial begin
    tb_layer_t wall;
    tb_layer_t panel;
    int        wall_texels;
    int        panel_width;
    int        panel_height;

    u_env.reset_all();
    u_env.set_display(WIDTH, HEIGHT, H_TOTAL, V_TOTAL, LEAD_LINES, LEAD_CYCLES, POSE_WINDOW);
    u_env.set_optics();
    u_env.set_background(30'h0c0_3010);

    // Wall, 3.8 m square at 1 m
    wall_texels = int'(3.8 * TEXELS_PER_METRE) & ~7;
    wall = u_env.quad(pose_facing(1.0, 0.0, 0.0, 0.0, 0.0, 0.0), 3.8, 3.8, wall_texels, wall_texels,
                      71, FMT_RGBA8);
    u_env.write_layer(0, wall);

    // Panel, 1.7 m x 1.2 m at 1.25 m, tilted and rolled
    panel_width = int'(1.7 * TEXELS_PER_METRE / 1.25) & ~7;
    panel_height = int'(1.2 * TEXELS_PER_METRE / 1.25) & ~3;
    panel = u_env.quad(
        pose_facing(
            1.25, 0.0, 0.0, 8.0, -12.0, 10.0
        ),
        1.7,
        1.2,
        panel_width,
        panel_height,
        72,
        FMT_RGB10A2,
        1'b1,
        1'b0
    );
    u_env.write_layer(MAX_LAYERS - 1, panel);
    u_env.commit();

    $display("FIGURE scene: wall %0d x %0d texels, panel %0d x %0d texels", wall_texels,
             wall_texels, panel_width, panel_height);

    // Run
    u_env.u_mem.latency_min = 100;
    u_env.u_mem.latency_max = 425;
    u_env.u_pose.max_angle  = 1.0;
    u_env.u_pose.max_shift  = 0.01;
    u_env.start(HEIGHT + 20);
    u_env.wait_frames(1);
    u_env.stop();

    // Verdict
    u_env.check_counters();
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0)
      sb.error($sformatf(
               "%0d underflow cycles, target 0", sb.underflow_cycles[0] + sb.underflow_cycles[1]));
    sb.check_accuracy(2 * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
