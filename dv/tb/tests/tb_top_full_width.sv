// =============================================================================
// tb_top_full_width.sv : full-frame scene on four full-width slices
// =============================================================================

module tb_top_full_width #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920,
    parameter int FIRST_ROW     = 576
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  // Display timing of the design point, four slices high
  localparam int WIDTH = 1920;
  localparam int HEIGHT = 128;
  localparam int V_TOTAL = 140;
  localparam int SLICES = HEIGHT / 32;

  // The rows shown are FIRST_ROW onwards of the 1920-row frame, by default
  // rows 576 to 703, where the panel's lines begin.
  localparam int FULL_HEIGHT = 1920;

  // Cycles by which each slice's first row pair must end before the slot of
  // its first row's last pixel, in both eyes
  localparam int MARGIN_TARGET = 400;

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
  // Timeline of each slice's first row pair
  // ---------------------------------------------------------------------------
  // Cycles counted from the slice's boundary, for each eye: transforms
  // written, first cell listed, first pixel and whole first row pair out of
  // the blend, and the slots of the first row's first and last pixels. Read
  // beats are counted per eye from the boundary to that eye's row pair end.
  longint boundary_cycle[SLICES];
  longint beats_at_boundary[SLICES];
  longint eye_beats[EYES] = '{0, 0};
  longint eye_beats_at_boundary[EYES][SLICES];
  longint pair_eye_beats[EYES][SLICES];
  longint eye_waits[EYES] = '{0, 0};
  longint full_cycles = 0;
  longint eye_waits_at_boundary[EYES][SLICES];
  longint full_at_boundary[SLICES];
  longint pair_eye_waits[EYES][SLICES];
  longint pair_full[EYES][SLICES];
  longint written_cycle[EYES][SLICES];
  longint listed_cycle[EYES][SLICES];
  longint pixel_cycle[EYES][SLICES];
  longint pair_cycle[EYES][SLICES];
  longint pair_beats[EYES][SLICES];
  int pair_pixels[EYES][SLICES];
  int late_slots[EYES][SLICES];
  longint slot_cycle[SLICES];
  longint last_slot_cycle[SLICES];
  bit timeline_on = 1'b0;
  int boundary_slice = -1;

  initial begin
    for (int k = 0; k < SLICES; k++) begin
      boundary_cycle[k]  = -1;
      slot_cycle[k]      = -1;
      last_slot_cycle[k] = -1;
      for (int e = 0; e < EYES; e++) begin
        written_cycle[e][k] = -1;
        listed_cycle[e][k]  = -1;
        pixel_cycle[e][k]   = -1;
        pair_cycle[e][k]    = -1;
        pair_beats[e][k]    = 0;
        pair_pixels[e][k]   = 0;
        late_slots[e][k]    = 0;
        pair_eye_beats[e][k] = 0;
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
        full_at_boundary[k] = full_cycles;
        for (int e = 0; e < EYES; e++) begin
          eye_beats_at_boundary[e][k] = eye_beats[e];
          eye_waits_at_boundary[e][k] = eye_waits[e];
        end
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
    if (timeline_on && u_env.slot_active === 1'b1 && u_env.slot_col == WIDTH - 1 &&
        u_env.slot_row % 32 == 0) begin
      k = int'(u_env.slot_row) / 32;
      if (k < SLICES && last_slot_cycle[k] < 0) last_slot_cycle[k] = sb.cycle;
    end
  end

  // Read beats per eye by the requester's ID, cycles in which a lane of the
  // eye asked and none was served, and cycles at the outstanding read limit
  always @(posedge u_env.clk) begin
    logic [REQUESTERS-1:0] asked;
    logic [REQUESTERS-1:0] served;
    asked  = u_env.u_dut.u_axi_read.unit_axi_req_valid;
    served = u_env.u_dut.u_axi_read.axi_unit_req_ready & asked;
    if (u_env.axi_rvalid === 1'b1 && u_env.axi_rready === 1'b1 &&
        int'(u_env.axi_rid) < 2 * LANE_LIMIT)
      eye_beats[int'(u_env.axi_rid)/LANE_LIMIT]++;
    for (int e = 0; e < EYES; e++) begin
      if (asked[e*LANE_LIMIT+:LANE_LIMIT] != '0 && served[e*LANE_LIMIT+:LANE_LIMIT] == '0)
        eye_waits[e]++;
    end
    if (u_env.u_dut.u_axi_read.outstanding_q == READ_LIMIT) full_cycles++;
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
            pair_eye_beats[e][k] = eye_beats[e] - eye_beats_at_boundary[e][k];
            pair_eye_waits[e][k] = eye_waits[e] - eye_waits_at_boundary[e][k];
            pair_full[e][k] = full_cycles - full_at_boundary[k];
          end
        end
      end
    end
  end

  // Where each eye waits between its first ray and its first row pair's
  // end: ray generator out of skid buffer credits, tag stage held, latency
  // FIFO full, FIFO head waiting for its fills or for the stream
  longint ray_cycle  [EYES][SLICES];
  longint stall_count[EYES][SLICES] [5];

  initial begin
    for (int e = 0; e < EYES; e++)
    for (int k = 0; k < SLICES; k++) begin
      ray_cycle[e][k] = -1;
      for (int w = 0; w < 5; w++) stall_count[e][k][w] = 0;
    end
  end

  for (genvar e = 0; e < EYES; e++) begin : g_stall
    always @(posedge u_env.clk) begin
      int k;
      k = -1;
      for (int j = 0; j < SLICES; j++)
      if (boundary_cycle[j] >= 0 && pair_cycle[e][j] < 0) begin
        k = j;
        break;
      end
      if (timeline_on && k >= 0) begin
        if (ray_cycle[e][k] < 0 && u_env.u_dut.g_eye[e].u_eye.raygen_lane_valid === 1'b1 &&
            int'(u_env.u_dut.g_eye[e].u_eye.raygen_lane_tag.row) / 32 == k)
          ray_cycle[e][k] = sb.cycle;
        if (ray_cycle[e][k] >= 0) begin
          if (u_env.u_dut.g_eye[e].u_eye.u_raygen.credit_q < 4) stall_count[e][k][0]++;
          if (u_env.u_dut.g_eye[e].u_eye.u_texel_fetch.advance === 1'b0) stall_count[e][k][1]++;
          if (u_env.u_dut.g_eye[e].u_eye.u_texel_fetch.latency_full === 1'b1)
            stall_count[e][k][2]++;
          if (u_env.u_dut.g_eye[e].u_eye.u_texel_fetch.latency_empty === 1'b0 &&
              u_env.u_dut.g_eye[e].u_eye.u_texel_fetch.head_released === 1'b0)
            stall_count[e][k][3]++;
          if (u_env.u_dut.g_eye[e].u_eye.u_texel_fetch.head_released === 1'b1 &&
              u_env.u_dut.g_eye[e].u_eye.u_texel_fetch.out_fetch_ready === 1'b0)
            stall_count[e][k][4]++;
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
    longint span;
    for (int k = 0; k < SLICES; k++) begin
      for (int e = 0; e < EYES; e++) begin
        span = pair_cycle[e][k] - boundary_cycle[k];
        $display(
            "FIGURE slice %0d rows %0d to %0d, %s eye, cycles from boundary: transforms %s, first cell %s, first pixel %s, first row pair %s (%0d of %0d pixels), first slot %s, bus occupancy to the row pair %0.1f%%, late slots %0d",
            k, FIRST_ROW + 32 * k, FIRST_ROW + 32 * k + 31, e == 0 ? "left" : "right", since(
            written_cycle[e][k], boundary_cycle[k]), since(listed_cycle[e][k], boundary_cycle[k]),
            since(pixel_cycle[e][k], boundary_cycle[k]), since(pair_cycle[e][k], boundary_cycle[k]
            ), pair_pixels[e][k], 2 * WIDTH, since(slot_cycle[k], boundary_cycle[k]),
            (pair_cycle[e][k] > boundary_cycle[k]) ? 100.0 * pair_beats[e][k] / (pair_cycle[e][k] - boundary_cycle[k]) : 0.0,
            late_slots[e][k]);
        $display(
            "FIGURE slice %0d %s eye: first row pair ends %s cycles before the slot of its first row's last pixel, its own reads %0.1f%% of the cycles to it (%0.1f%% of the bus's beats), %0d cycles waiting for the address channel, %0d at the read limit",
            k, e == 0 ? "left" : "right", since(last_slot_cycle[k], pair_cycle[e][k]),
            (span > 0) ? 100.0 * pair_eye_beats[e][k] / span : 0.0,
            (pair_beats[e][k] > 0) ? 100.0 * pair_eye_beats[e][k] / pair_beats[e][k] : 0.0,
            pair_eye_waits[e][k], pair_full[e][k]);
        $display(
            "FIGURE slice %0d %s eye: first ray %s, then %0d cycles out of credits, %0d tag held, %0d latency FIFO full, %0d head waiting for fills, %0d head waiting for the stream",
            k, e == 0 ? "left" : "right", since(ray_cycle[e][k], boundary_cycle[k]),
            stall_count[e][k][0], stall_count[e][k][1], stall_count[e][k][2], stall_count[e][k][3],
            stall_count[e][k][4]);
      end
    end
  endtask

  // Smallest margin of each eye over the slices
  task automatic check_margins();
    longint margin;
    longint smallest;
    int     slice;
    for (int e = 0; e < EYES; e++) begin
      smallest = -1;
      slice = -1;
      for (int k = 0; k < SLICES; k++) begin
        if (pair_cycle[e][k] < 0 || last_slot_cycle[k] < 0) begin
          sb.error($sformatf(
                   "slice %0d %s eye: no first row pair or no last slot to time it by",
                   k,
                   e == 0 ? "left" : "right"
                   ));
          continue;
        end
        margin = last_slot_cycle[k] - pair_cycle[e][k];
        if (slice < 0 || margin < smallest) begin
          smallest = margin;
          slice = k;
        end
      end
      if (slice < 0) continue;
      $display(
          "FIGURE %s eye: first row pairs end at least %0d cycles before their first rows' last slots (slice %0d, rows %0d to %0d), target %0d",
          e == 0 ? "left" : "right", smallest, slice, FIRST_ROW + 32 * slice,
          FIRST_ROW + 32 * slice + 31, MARGIN_TARGET);
      // +margin_unchecked reports the margins without holding them to the
      // target, which top_full_width_margin checks on the same scene
      if (smallest < MARGIN_TARGET && !$test$plusargs("margin_unchecked"))
        sb.error($sformatf(
                 "%s eye: first row pair of slice %0d ends %0d cycles before its first row's last slot, target %0d",
                 e == 0 ? "left" : "right",
                 slice,
                 smallest,
                 MARGIN_TARGET
                 ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // The full-size frame's wall and translucent panel
  initial begin
    u_env.reset_all();
    u_scene.set_display(WIDTH, HEIGHT, V_TOTAL);
    sb.memory.write_grid(u_env.GRID_BASE_LEFT, WIDTH, HEIGHT, 50.0, 0.04, 0.15, 0.03,
                         u_env.EYE_CANT, FIRST_ROW, FULL_HEIGHT);
    sb.memory.write_grid(u_env.GRID_BASE_RIGHT, WIDTH, HEIGHT, 50.0, -0.04, 0.15, 0.03,
                         -u_env.EYE_CANT, FIRST_ROW, FULL_HEIGHT);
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
    check_margins();
    u_env.check_counters();
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0)
      sb.error($sformatf(
               "%0d underflow cycles, target 0", sb.underflow_cycles[0] + sb.underflow_cycles[1]));
    sb.check_accuracy(2 * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
