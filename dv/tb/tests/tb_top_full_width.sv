// =============================================================================
// tb_top_full_width.sv : full-frame scene on four full-width slices
// =============================================================================

module tb_top_full_width #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  // Display timing of the design point, four slices high
  localparam int WIDTH = 1920;
  localparam int HEIGHT = 128;
  localparam int V_TOTAL = 140;
  localparam int SLICES = HEIGHT / 32;

  // The rows shown are rows 576 to 703 of the 1920-row frame, where the
  // panel's lines begin.
  localparam int FULL_HEIGHT = 1920;
  localparam int FIRST_ROW = 576;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("full_width"),
      .WATCHDOG_CYCLES(2_000_000)
  ) u_env ();

  tb_full_frame_scene #(.MAX_LAYERS(MAX_LAYERS)) u_scene ();

  // ---------------------------------------------------------------------------
  // Lens grids of the full-size display, cut to the rows shown
  // ---------------------------------------------------------------------------
  task automatic write_window_grid(input longint unsigned base, input real centre_x);
    int  points;
    int  pitch;
    real nx;
    real ny;
    real r2;
    real scale;
    real tan_half;

    points   = WIDTH / 32 + 1;
    pitch    = 128 * ((points + 15) / 16);
    tan_half = $tan(50.0 * PI / 180.0);
    for (int j = 0; j <= SLICES; j++) begin
      for (int i = 0; i < points; i++) begin
        nx    = 2.0 * (32.0 * i) / WIDTH - 1.0 - centre_x;
        ny    = 1.0 - 2.0 * (32.0 * j + FIRST_ROW) / FULL_HEIGHT;
        r2    = nx * nx + ny * ny;
        scale = tan_half * (1.0 + 0.15 * r2 + 0.03 * r2 * r2);
        sb.memory.write_word(base + j * pitch + 8 * i, real_to_fp32(nx * scale));
        sb.memory.write_word(base + j * pitch + 8 * i + 4, real_to_fp32(ny * scale));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Timeline of each slice's first row pair
  // ---------------------------------------------------------------------------
  // Cycles counted from the slice's boundary, for each eye: transforms
  // written, first cell listed, first pixel and whole first row pair out of
  // the blend, and the slice's first slot.
  longint boundary_cycle[SLICES];
  longint beats_at_boundary[SLICES];
  longint written_cycle[EYES][SLICES];
  longint listed_cycle[EYES][SLICES];
  longint pixel_cycle[EYES][SLICES];
  longint pair_cycle[EYES][SLICES];
  longint pair_beats[EYES][SLICES];
  int pair_pixels[EYES][SLICES];
  int late_slots[EYES][SLICES];
  longint slot_cycle[SLICES];
  bit timeline_on = 1'b0;
  int boundary_slice = -1;

  initial begin
    for (int k = 0; k < SLICES; k++) begin
      boundary_cycle[k] = -1;
      slot_cycle[k]     = -1;
      for (int e = 0; e < EYES; e++) begin
        written_cycle[e][k] = -1;
        listed_cycle[e][k]  = -1;
        pixel_cycle[e][k]   = -1;
        pair_cycle[e][k]    = -1;
        pair_beats[e][k]    = 0;
        pair_pixels[e][k]   = 0;
        late_slots[e][k]    = 0;
      end
    end
  end

  always @(posedge u_env.clk) begin
    int k;
    if (timeline_on && u_env.u_dut.frame_setup_slice_start === 1'b1) begin
      k = int'(u_env.u_dut.frame_setup_slice_index);
      if (k < SLICES && boundary_cycle[k] < 0) begin
        boundary_cycle[k]    = sb.cycle;
        beats_at_boundary[k] = u_env.u_mem.beats;
      end
    end
    for (int e = 0; e < EYES; e++) begin
      if (timeline_on && u_env.u_dut.setup_eye_ready[e] === 1'b1) begin
        k = int'(u_env.u_dut.setup_eye_slice);
        if (k < SLICES && written_cycle[e][k] < 0) written_cycle[e][k] = sb.cycle;
      end
    end
    if (timeline_on && u_env.slot_active === 1'b1 && u_env.slot_col == 0 &&
        u_env.slot_row % 32 == 0) begin
      k = int'(u_env.slot_row) / 32;
      if (k < SLICES && slot_cycle[k] < 0) slot_cycle[k] = sb.cycle;
    end
  end

  for (genvar e = 0; e < EYES; e++) begin : g_probe
    always @(posedge u_env.clk) begin
      int k;
      int row;
      if (timeline_on && u_env.u_dut.g_eye[e].u_eye.u_binner.list_write === 1'b1) begin
        k = int'(u_env.u_dut.g_eye[e].u_eye.u_binner.slice_q);
        if (k < SLICES && listed_cycle[e][k] < 0) listed_cycle[e][k] = sb.cycle;
      end
      if (timeline_on && u_env.u_dut.g_eye[e].u_eye.blend_out_valid === 1'b1) begin
        row = int'(u_env.u_dut.g_eye[e].u_eye.blend_out_tag.row);
        k   = row / 32;
        if (row % 32 < 2 && k < SLICES) begin
          if (pixel_cycle[e][k] < 0) pixel_cycle[e][k] = sb.cycle;
          pair_pixels[e][k]++;
          if (pair_pixels[e][k] == 2 * WIDTH) begin
            pair_cycle[e][k] = sb.cycle;
            pair_beats[e][k] = u_env.u_mem.beats - beats_at_boundary[k];
          end
        end
      end
    end
  end

  // Late slots, the first few of each eye printed with their place
  int underflow_seen[EYES] = '{0, 0};

  always @(posedge u_env.clk) begin
    for (int e = 0; e < EYES; e++) begin
      if (sb.underflow_cycles[e] != underflow_seen[e]) begin
        underflow_seen[e] = sb.underflow_cycles[e];
        if (int'(u_env.slot_row) / 32 < SLICES) late_slots[e][int'(u_env.slot_row)/32]++;
        if (underflow_seen[e] <= 10)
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

  function automatic string since(input longint cycle, input longint origin);
    return (cycle < 0 || origin < 0) ? "none" : $sformatf("%0d", cycle - origin);
  endfunction

  task automatic report_timeline();
    for (int k = 0; k < SLICES; k++) begin
      for (int e = 0; e < EYES; e++) begin
        $display(
            "FIGURE slice %0d rows %0d to %0d, %s eye, cycles from boundary: transforms %s, first cell %s, first pixel %s, first row pair %s (%0d of %0d pixels), first slot %s, bus occupancy to the row pair %0.1f%%, late slots %0d",
            k, FIRST_ROW + 32 * k, FIRST_ROW + 32 * k + 31, e == 0 ? "left" : "right", since(
            written_cycle[e][k], boundary_cycle[k]), since(listed_cycle[e][k], boundary_cycle[k]),
            since(pixel_cycle[e][k], boundary_cycle[k]), since(pair_cycle[e][k], boundary_cycle[k]
            ), pair_pixels[e][k], 2 * WIDTH, since(slot_cycle[k], boundary_cycle[k]),
            (pair_cycle[e][k] > boundary_cycle[k]) ? 100.0 * pair_beats[e][k] / (pair_cycle[e][k] - boundary_cycle[k]) : 0.0,
            late_slots[e][k]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // The full-size frame's wall and translucent panel
  initial begin
    u_env.reset_all();
    u_scene.set_display(WIDTH, HEIGHT, V_TOTAL);
    write_window_grid(u_env.GRID_BASE_LEFT, 0.04);
    write_window_grid(u_env.GRID_BASE_RIGHT, -0.04);
    u_scene.write_layers();

    // Run
    u_scene.set_traffic();
    u_env.start(HEIGHT + 2);
    timeline_on = 1'b1;
    u_env.wait_frames(1);
    u_env.stop();
    timeline_on = 1'b0;

    // Verdict
    report_timeline();
    u_env.check_counters();
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0)
      sb.error($sformatf(
               "%0d underflow cycles, target 0", sb.underflow_cycles[0] + sb.underflow_cycles[1]));
    sb.check_accuracy(2 * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
