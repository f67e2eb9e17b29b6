// =============================================================================
// tb_top_behind_slices.sv : eyes far behind, whole slices skipped
// =============================================================================

module tb_top_behind_slices #(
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
      .TEST_NAME      ("behind_slices"),
      .WATCHDOG_CYCLES(600_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  // Lines of 146 core cycles with one slot a cycle in the loaded frame, and
  // five cycles a slot from its take point on. LEAD_CYCLES is kept above
  // POSE_WINDOW so that every window lies inside one line and does not
  // depend on the measured line length, which changes with the rate.
  localparam int WIDTH = 128;
  localparam int HEIGHT = 96;
  localparam int H_TOTAL = 146;
  localparam int LEAD_CYCLES = 130;
  localparam int POSE_WINDOW = 120;
  localparam int SLOW_RATE_DEN = 5;
  localparam int PAIRS = HEIGHT / 2;
  localparam int SLICES = HEIGHT / 32;
  localparam int PAIRS_PER_SLICE = 16;
  localparam logic [29:0] BACKGROUND = 30'h0204_8123;

  // Lane latency from a row pair's first issue to its first lane sample, as
  // in the stall tests
  localparam int PIPELINE_ALLOWANCE = 700;

  // ---------------------------------------------------------------------------
  // Stimulus settings
  // ---------------------------------------------------------------------------
  // A lead of three lines leaves each slice's listing to the last lines
  // before it, so an eye far behind passes whole slices while their lists
  // are still being written. Blanking holds the take's work after line H at
  // the fast rate, and the display starts early enough for the immediate
  // take to arm its frame.
  int lead_lines = 3;
  int ar_stall_percent = 50;
  int r_gap_percent = 72;
  int texel_scale = 1;
  int v_total;
  int first_line;

  initial begin
    void'($value$plusargs("lead_lines=%d", lead_lines));
    void'($value$plusargs("ar_stall=%d", ar_stall_percent));
    void'($value$plusargs("r_gap=%d", r_gap_percent));
    void'($value$plusargs("texel_scale=%d", texel_scale));
    v_total = HEIGHT + lead_lines + 13;
    first_line = v_total - lead_lines - 28;
  end

  // ---------------------------------------------------------------------------
  // Line starts and first lane samples
  // ---------------------------------------------------------------------------
  longint line_cycle[longint];

  always @(posedge u_env.clk) begin
    if (u_env.disp_line_start === 1'b1)
      line_cycle[longint'(u_env.line_frame)*4096+int'(u_env.disp_line_index)] = sb.cycle;
  end

  // Index 0 is the loaded frame, the first produced, and 1 the slow frame
  bit     parity_known = 1'b0;
  logic   first_parity;
  longint first_sample        [2][EYES][PAIRS];

  initial foreach (first_sample[f, e, p]) first_sample[f][e][p] = -1;

  function automatic void note(input int eye, input slv_pixel_tag_t tag);
    int frame;
    int pair;
    if (!parity_known) begin
      parity_known = 1'b1;
      first_parity = tag.frame;
    end
    frame = (tag.frame == first_parity) ? 0 : 1;
    pair  = int'(tag.row) / 2;
    if (pair >= PAIRS) return;
    if (first_sample[frame][eye][pair] < 0) first_sample[frame][eye][pair] = sb.cycle;
  endfunction

  for (genvar e = 0; e < EYES; e++) begin : g_trace_eye
    for (genvar l = 0; l < LANES_PER_EYE; l++) begin : g_trace_lane
      always @(posedge u_env.clk) begin
        if (u_env.rst_n && u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid === 1'b1)
          note(e, u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // Three cylinders around the head cover the whole view. At the default
  // scale each has about 1.7 level-0 texels per pixel and a LOD bias of -1,
  // so every cell samples level 0 of three layers. The back one is opaque,
  // so that no expected pixel equals the background and every filled slot
  // is told apart.
  localparam real ARC = 6.0;
  localparam real HEIGHT_OVER_RADIUS = 3.2;
  localparam int TEXELS_ACROSS = 548;
  localparam int TEXELS_UP = 292;

  localparam int DRUMS = 3;

  tb_layer_t drums     [DRUMS];
  int        drum_index[DRUMS];

  function automatic tb_layer_t drum(input real radius, input real yaw, input int seed,
                                     input int format, input bit use_alpha);
    tb_layer_t layer;
    layer = u_env.cylinder(
        pose_axis_angle(
            0.0, 1.0, 0.0, yaw, 0.0, 0.0, 0.0
        ),
        radius,
        ARC,
        ARC / HEIGHT_OVER_RADIUS,
        texel_scale * TEXELS_ACROSS,
        texel_scale * TEXELS_UP,
        seed,
        format,
        use_alpha,
        1'b0
    );
    layer.lod_bias = -real'(texel_scale);
    return layer;
  endfunction

  task automatic build_scene();
    u_env.set_display(WIDTH, HEIGHT, H_TOTAL, v_total, lead_lines, LEAD_CYCLES, POSE_WINDOW);
    u_env.u_display.rate_num = 1;
    u_env.u_display.rate_den = 1;
    u_env.set_optics();
    u_env.set_background(BACKGROUND);
    drums[0]   = drum(3.0, 0.0, 301, FMT_RGBA8, 1'b0);
    drums[1]   = drum(2.2, 0.3, 302, FMT_RGB10A2, 1'b1);
    drums[2]   = drum(1.5, -0.2, 303, FMT_RGBA8, 1'b1);
    drum_index = '{0, MAX_LAYERS / 2, MAX_LAYERS - 1};
    for (int k = 0; k < DRUMS; k++) u_env.write_layer(drum_index[k], drums[k]);
    u_env.commit();
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
  endtask

  // Without the bias the next frame samples every drum at level 1
  task automatic lighten_scene();
    for (int k = 0; k < DRUMS; k++) begin
      drums[k].lod_bias = 0.0;
      u_env.write_layer(drum_index[k], drums[k]);
    end
    u_env.commit();
  endtask

  // ---------------------------------------------------------------------------
  // Loaded frame
  // ---------------------------------------------------------------------------
  // A row pair with no lane sample was skipped whole, or lost every cell, so
  // all of its slots carry the background. A sampled row pair must have
  // begun before its first slot had passed by more than the lane latency.
  int skipped_pairs  [EYES];
  int emptied_slices [EYES];
  int trailing_slices[EYES];

  function automatic void check_loaded_frame(input int frame);
    longint first_slot;
    longint delay;
    longint largest_delay;
    int     filled;
    int     first_row;
    int     trailing;
    int     sampled_in_slice;
    string  pattern;
    for (int e = 0; e < EYES; e++) begin
      skipped_pairs[e] = 0;
      emptied_slices[e] = 0;
      trailing_slices[e] = 0;
      largest_delay = -(longint'(1) << 40);
      first_row = -1;
      for (int row = 0; row < HEIGHT && first_row < 0; row++) begin
        if (sb.filled_in_row(e, frame, row) != 0) first_row = row;
      end

      for (int pair = 0; pair < PAIRS; pair++) begin
        filled = sb.filled_in_row(e, frame, 2 * pair) + sb.filled_in_row(e, frame, 2 * pair + 1);
        if (first_sample[0][e][pair] < 0) begin
          skipped_pairs[e]++;
          if (filled != 2 * WIDTH)
            sb.error($sformatf(
                     "eye %0d rows %0d and %0d: no lane sample, but only %0d of %0d slots carry the background",
                     e,
                     2 * pair,
                     2 * pair + 1,
                     filled,
                     2 * WIDTH
                     ));
          continue;
        end
        first_slot = line_cycle[longint'(frame)*4096+2*pair];
        delay = first_sample[0][e][pair] - first_slot;
        if (delay > largest_delay) largest_delay = delay;
        if (delay > PIPELINE_ALLOWANCE)
          sb.error($sformatf(
                   "eye %0d rows %0d and %0d: first lane sample %0d cycles after the first slot, the row pair was not skipped",
                   e,
                   2 * pair,
                   2 * pair + 1,
                   delay
                   ));
      end

      // Row pairs skipped up to the end of each slice, shown as one letter a
      // row pair (s skipped, p sampled)
      for (int slice = 0; slice < SLICES; slice++) begin
        pattern = "";
        trailing = 0;
        sampled_in_slice = 0;
        for (int k = 0; k < PAIRS_PER_SLICE; k++) begin
          if (first_sample[0][e][slice*PAIRS_PER_SLICE+k] < 0) begin
            pattern = {pattern, "s"};
            trailing++;
          end else begin
            pattern  = {pattern, "p"};
            trailing = 0;
            sampled_in_slice++;
          end
        end
        if (sampled_in_slice == 0) emptied_slices[e]++;
        if (trailing >= 2) trailing_slices[e]++;
        $display("FIGURE eye %0d slice %0d: %s, last %0d row pairs skipped", e, slice, pattern,
                 trailing);
      end
      $display(
          "FIGURE eye %0d: %0d row pairs skipped whole, %0d slices ending in two or more skipped row pairs, %0d slices skipped whole, first filled row %0d, first lane sample at most %0d cycles after its first slot",
          e, skipped_pairs[e], trailing_slices[e], emptied_slices[e], first_row, largest_delay);
      $display(
          "FIGURE eye %0d: %0d underflow cycles, %0d background slots, %0d slots filled, %0d pixels kept",
          e, sb.underflow_cycles[e], sb.background_slots[e], sb.filled_in_frame(e, frame),
          WIDTH * HEIGHT - sb.filled_in_frame(e, frame));

      // The load must reach the case
      if (trailing_slices[e] == 0)
        sb.error(
            $sformatf(
            "eye %0d: no slice ended in two skipped row pairs, the load did not reach the case", e
            ));
    end
  endfunction

  // UNDERFLOW counters against the filled slots of the streams so far
  task automatic check_underflow(input string when);
    logic [31:0] value;
    int          low;
    int          high;
    for (int e = 0; e < EYES; e++) begin
      low  = sb.underflow_cycles[e] + sb.background_slots[e];
      high = low + sb.background_either[e];
      u_env.read_counter(e ? COUNT_UNDERFLOW_RIGHT : COUNT_UNDERFLOW_LEFT, value);
      $display("FIGURE %s eye %0d: UNDERFLOW counter %0d, filled slots %0d to %0d", when, e, value,
               low, high);
      if (longint'(value) < low || longint'(value) > high)
        sb.error($sformatf(
                 "%s eye %0d: UNDERFLOW counter %0d, the stream showed %0d to %0d filled slots",
                 when,
                 e,
                 value,
                 low,
                 high
                 ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int     loaded;
    longint load_start;
    longint load_end;
    int     late_most;

    u_env.reset_all();
    build_scene();

    // Random latency of 100 to 425 cycles under heavy read backpressure
    u_env.u_mem.ar_stall_percent = ar_stall_percent;
    u_env.u_mem.r_gap_percent = r_gap_percent;
    $display(
        "FIGURE loaded frame: LEAD_LINES %0d, V_TOTAL %0d, latency %0d to %0d, AR ready withheld %0d%%, R idle %0d%% of cycles",
        lead_lines, v_total, u_env.u_mem.latency_min, u_env.u_mem.latency_max, ar_stall_percent,
        r_gap_percent);

    load_start = sb.cycle;
    u_env.start(first_line);
    u_env.wait_line(0);
    loaded = u_env.line_frame;
    if (sb.mode_of(loaded) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d after the first take is not produced", loaded));
    u_env.wait_line(HEIGHT - 16);
    lighten_scene();

    // Load drops at the take point, and the display slows to a fifth of its rate
    u_env.wait_line(HEIGHT);
    load_end = sb.cycle;
    u_env.u_mem.ar_stall_percent = 0;
    u_env.u_mem.r_gap_percent = 0;
    u_env.u_display.rate_den = SLOW_RATE_DEN;
    u_env.wait_line(HEIGHT + 2);
    check_loaded_frame(loaded);
    check_underflow("loaded frame");

    // Slow frame, in time from slot (0, 0)
    u_env.wait_line(0);
    if (sb.mode_of(loaded + 1) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d at the slow rate is not produced", loaded + 1));
    u_env.stop();
    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE slow frame eye %0d: %0d slots filled", e, sb.filled_in_frame(e, loaded + 1));
      if (sb.filled_in_frame(e, loaded + 1) != 0)
        sb.error($sformatf(
                 "eye %0d: %0d slots filled in the slow frame, the engine did not recover",
                 e,
                 sb.filled_in_frame(
                     e, loaded + 1
                 )
                 ));
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (first_sample[1][e][pair] < 0)
          sb.error($sformatf(
                   "eye %0d rows %0d and %0d of the slow frame: no lane sample",
                   e,
                   2 * pair,
                   2 * pair + 1
                   ));
      end
    end
    sb.report_filled();

    // Late slices are left open up to the boundaries of the loaded frame
    late_most = 0;
    foreach (sb.slice_boundary[key]) begin
      if (sb.slice_boundary[key] >= load_start && sb.slice_boundary[key] <= load_end) late_most++;
    end
    check_underflow("end");
    u_env.check_counters(0, late_most, 0);
    sb.check_accuracy(2 * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
