// =============================================================================
// tb_top_geo_display.sv : display sizes and lens grids at their limits
// =============================================================================

module tb_top_geo_display #(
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
      .TEST_NAME      ("geo_display"),
      .WATCHDOG_CYCLES(900_000)
  ) u_env ();

  longint image_samples[EYES][LANES_PER_EYE][LAYER_LIMIT];

  for (genvar e = 0; e < EYES; e++) begin : g_image_eye
    for (genvar l = 0; l < LANES_PER_EYE; l++) begin : g_image_lane
      tb_geom_image_check #(
          .EYE(e)
      ) u_check (
          .clk          (u_env.clk),
          .rst_n        (u_env.rst_n),
          .valid        (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid),
          .tag          (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag),
          .sample       (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.sample),
          .layer_samples(image_samples[e][l])
      );

      tb_geo_hit_record #(
          .EYE(e)
      ) u_record (
          .clk   (u_env.clk),
          .rst_n (u_env.rst_n),
          .valid (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid),
          .tag   (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag),
          .sample(u_env.g_probe_eye[e].g_probe_lane[l].u_probe.sample)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Display and lens from plusargs
  // ---------------------------------------------------------------------------
  int  width;
  int  height;
  int  h_total;
  int  v_total;
  int  lead_lines;
  int  lead_cycles;
  int  pose_window;
  real half_fov;
  real k1;
  bit  mirror;

  initial begin
    if (!$value$plusargs("width=%d", width)) width = 256;
    if (!$value$plusargs("height=%d", height)) height = 256;
    if (!$value$plusargs("h_total=%d", h_total)) h_total = width + 32;
    if (!$value$plusargs("v_total=%d", v_total)) v_total = height + 20;
    if (!$value$plusargs("lead_lines=%d", lead_lines)) lead_lines = 11;
    if (!$value$plusargs("lead_cycles=%d", lead_cycles)) lead_cycles = 600;
    if (!$value$plusargs("pose_window=%d", pose_window)) pose_window = 500;
    if (!$value$plusargs("half_fov=%f", half_fov)) half_fov = 50.0;
    if (!$value$plusargs("k1=%f", k1)) k1 = 0.15;
    mirror = $test$plusargs("mirror");
  end

  // The x tangents of both grids change sign, which mirrors the view
  function automatic void mirror_grid(input longint unsigned base);
    int                     points;
    longint unsigned        address;
    logic            [31:0] word;
    points = width / 32 + 1;
    for (int j = 0; j <= height / 32; j++) begin
      for (int i = 0; i < points; i++) begin
        address = base + j * 128 * ((points + 15) / 16) + 8 * i;
        word = sb.memory.read_word(address);
        sb.memory.write_word(address, word ^ 32'h8000_0000);
      end
    end
  endfunction

  // Largest tangent of the grids, printed with the figures
  function automatic real largest_tangent(input longint unsigned base);
    int  points;
    real largest;
    real value;
    points  = width / 32 + 1;
    largest = 0.0;
    for (int j = 0; j <= height / 32; j++) begin
      for (int i = 0; i < points; i++) begin
        for (int k = 0; k < 2; k++) begin
          value = fabs(
              fp32_to_real(
                  sb.memory.read_word(base + j * 128 * ((points + 15) / 16) + 8 * i + 4 * k))
          );
          if (value > largest) largest = value;
        end
      end
    end
    return largest;
  endfunction

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  tb_layer_t layer;
  int        line_cycles;
  int        first_line;
  int        enable_line;
  int        frames;
  int        idle_frames;

  initial begin
    #1;  // after the plusargs
    u_env.reset_all();
    u_env.set_display(width, height, h_total, v_total, lead_lines, lead_cycles, pose_window);
    u_env.set_optics(half_fov);
    u_env.set_grids(half_fov, k1);
    if (mirror) begin
      mirror_grid(u_env.GRID_BASE_LEFT);
      mirror_grid(u_env.GRID_BASE_RIGHT);
    end
    $display(
        "FIGURE display %0d x %0d, %0d slots, %0d lines, grid pitch %0d bytes, tangents up to %0.3f",
        width, height, h_total, v_total, 128 * ((width / 32 + 16) / 16), largest_tangent(
        u_env.GRID_BASE_LEFT));
    u_env.set_background(30'($urandom));

    // Opaque wall around the viewer behind everything
    layer = u_env.cylinder(pose_axis_angle(0.0, 1.0, 0.0, 0.0, 0.0, 0.0, 0.0), 6.0, 6.0, 3.0, 512,
                           256, 40, FMT_RGBA8);
    layer.lod_bias = 0.5;
    u_env.write_layer(0, layer);

    // Random panels, and one head-locked panel over the lens centre
    u_env.write_layer(1, u_env.random_quad(41));
    u_env.write_layer(MAX_LAYERS - 2, u_env.random_quad(42));
    layer = u_env.quad(
        pose_axis_angle(
            1.0, 0.0, 0.0, 0.3, 0.05, -0.02, -1.5
        ),
        0.5,
        0.4,
        96,
        80,
        44,
        FMT_RGB10A2,
        1'b1,
        1'b0
    );
    layer.head_locked = 1'b1;
    u_env.write_layer(MAX_LAYERS - 1, layer);

    u_env.commit();
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
    // Enable far enough ahead of line 0 that the immediate take produces the
    // next frame, whatever the line length
    line_cycles = (h_total * 425 + 350) / 351;
    first_line = v_total - lead_lines - (4_000 + line_cycles - 1) / line_cycles - 3;
    void'($value$plusargs("first_line=%d", first_line));
    if ($value$plusargs("enable_line=%d", enable_line)) begin
      u_env.u_display.start(first_line);
      u_env.u_pose.active = 1'b1;
      if ($value$plusargs("idle_frames=%d", idle_frames)) u_env.wait_frames(idle_frames);
      u_env.wait_line(enable_line);
      u_env.enable(1'b1);
    end else begin
      u_env.start(first_line);
    end
    if (!$value$plusargs("frames=%d", frames)) frames = 1;
    u_env.wait_frames(frames);
    u_env.stop();
    u_env.check_counters();
    tb_geo_hits_pkg::check_whole_eyes();
    sb.check_accuracy(2 * width * height * frames);
    u_env.finish();
  end

endmodule
