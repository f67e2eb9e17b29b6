// =============================================================================
// tb_top_recovery.sv : memory stalls and overload, recovery within the frame
// =============================================================================

module tb_top_recovery #(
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
      .TEST_NAME      ("recovery"),
      .WATCHDOG_CYCLES(420_000)
  ) u_env ();

  localparam int PANELS = 3;
  localparam int PIPELINE_ALLOWANCE = 700;
  localparam logic [31:0] UNDERFLOW_BITS = (32'h1 << IRQ_UNDERFLOW_LEFT) |
      (32'h1 << IRQ_UNDERFLOW_RIGHT);

  // ---------------------------------------------------------------------------
  // Stimulus settings
  // ---------------------------------------------------------------------------
  int stall_line = 110;
  int stall_cycles = 4200;
  bit stall_address = 1'b0;
  int end_row = -1;
  int end_offset = 0;
  int pairs_late = 2;
  bit overload = 1'b0;
  int overload_ar_stall = 50;
  int overload_r_gap = 92;

  initial begin
    void'($value$plusargs("stall_line=%d", stall_line));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    void'($value$plusargs("end_row=%d", end_row));
    void'($value$plusargs("end_offset=%d", end_offset));
    void'($value$plusargs("pairs_late=%d", pairs_late));
    void'($value$plusargs("ar_stall=%d", overload_ar_stall));
    void'($value$plusargs("r_gap=%d", overload_r_gap));
    stall_address = $test$plusargs("address");
    overload = $test$plusargs("overload");
  end

  // ---------------------------------------------------------------------------
  // Display time
  // ---------------------------------------------------------------------------
  function automatic real slot_time();
    return real'(u_env.u_display.rate_den) / real'(u_env.u_display.rate_num);
  endfunction

  function automatic real line_time();
    return u_env.u_display.h_total * slot_time();
  endfunction

  // Row by which a ray generator that skips every row pair whose first slot
  // has passed is back in time after a stall. The withheld reads return
  // within one latency and 128 reads of four beats, the row pair in progress
  // finishes at one pixel per clock, and each later row pair gains its
  // display time less its production time until the head start and the
  // pipeline allowance are covered.
  function automatic int skip_bound(input longint line_cycle, input int line,
                                    input longint stall_end);
    longint resume;
    real    gain;
    real    head_start;
    int     row;
    resume = stall_end + u_env.u_mem.latency_max + BEATS_PER_LINE * READ_LIMIT + 2 * u_env.width
        + PIPELINE_ALLOWANCE;
    row = line + int'($ceil(real'(resume - line_cycle) / line_time()));
    row = (row + 1) & ~1;
    gain = 2.0 * line_time() - 2.0 * u_env.width;
    head_start = 2.0 * u_env.width - u_env.width * slot_time();
    return row + 2 * int'($ceil((head_start + PIPELINE_ALLOWANCE) / gain));
  endfunction

  // ---------------------------------------------------------------------------
  // Row pairs begun after a stall
  // ---------------------------------------------------------------------------
  // The first lane sample of each row pair of the stalled frame shows when
  // the engine began it, or that it passed over it
  bit     tracing = 1'b0;
  longint pair_sample    [EYES][int];

  function automatic void note_sample(input int eye, input int row);
    if (!pair_sample[eye].exists(row / 2)) pair_sample[eye][row/2] = sb.cycle;
  endfunction

  for (genvar e = 0; e < EYES; e++) begin : g_trace_eye
    for (genvar l = 0; l < LANES_PER_EYE; l++) begin : g_trace_lane
      always @(posedge u_env.clk) begin
        if (tracing && u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid === 1'b1)
          note_sample(e, int'(u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag.row));
      end
    end
  end

  // Row pairs from the stall's line to two past the recovery, those begun
  // before the stall ended left out. A row pair whose first slot has passed
  // when its first cell would issue is skipped, so its first lane sample
  // may follow that slot by the lane's latency only, which the pipeline
  // allowance bounds.
  function automatic void report_pairs(input int eye, input longint stall_start,
                                       input longint stall_end, input int last_row);
    longint first_slot;
    for (int row = stall_line & ~1; row <= last_row && row < u_env.height; row += 2) begin
      first_slot = stall_start + longint'((row - stall_line) * line_time());
      if (!pair_sample[eye].exists(row / 2))
        $display("FIGURE eye %0d rows %0d and %0d: no lane sample, passed over", eye, row, row + 1);
      else if (pair_sample[eye][row/2] >= stall_end) begin
        if (pair_sample[eye][row/2] - first_slot > PIPELINE_ALLOWANCE)
          sb.error($sformatf(
                   "eye %0d rows %0d and %0d: first lane sample %0d cycles after the first slot, the row pair was not skipped",
                   eye,
                   row,
                   row + 1,
                   pair_sample[eye][row/2] - first_slot
                   ));
        $display(
            "FIGURE eye %0d rows %0d and %0d: first lane sample %0d cycles from the first slot",
            eye, row, row + 1, pair_sample[eye][row/2] - first_slot);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Skip rule after a stall
  // ---------------------------------------------------------------------------
  // Slots count W to a row from row 0, and a row's first slot comes at its
  // line's strobe, placed from the stall's line
  localparam int SLOT_TOLERANCE = 4;
  localparam int QUEUED_PIXELS = 768;

  function automatic longint slot_at(input longint at, input longint stall_start);
    real    since;
    longint lines;
    real    into_line;
    since = real'(at - stall_start);
    lines = longint'($floor(since / line_time()));
    into_line = $floor((since - real'(lines) * line_time()) / slot_time());
    if (into_line > real'(u_env.width)) into_line = real'(u_env.width);
    return (stall_line + lines) * u_env.width + longint'(into_line);
  endfunction

  // First lane sample of the first row pair after a row pair, or the end of
  // the frame's active lines
  function automatic longint next_sample(input int eye, input int pair, input longint stall_start);
    for (int later = pair + 1; later < u_env.height / 2; later++)
    if (pair_sample[eye].exists(later)) return pair_sample[eye][later];
    return stall_start + longint'((u_env.height - stall_line) * line_time());
  endfunction

  // A row pair is judged before the first lane sample of the next row pair
  // begun. Until a row pair issued after the stall has been sampled, the
  // flight in use was measured in time, so a skipped row pair's first slot
  // came less than 5 W + 768 slots after the next slot. Once a row with no
  // filled slot has ended, only row pairs whose first slot had passed are
  // skipped. A row pair judged after that is one whose previous two row
  // pairs began after the row ended.
  function automatic void check_skip_rule(input int eye, input int frame, input longint stall_start,
                                          input longint stall_end);
    longint behind_sample;
    longint clean_end;
    longint judged_by;
    longint first_slot;
    longint next_slot;
    longint begun         [$];
    bit     filled_seen;
    behind_sample = -1;
    foreach (pair_sample[eye][pair]) begin
      if (pair_sample[eye][pair] >= stall_end &&
          (behind_sample < 0 || pair_sample[eye][pair] < behind_sample))
        behind_sample = pair_sample[eye][pair];
    end
    clean_end   = -1;
    filled_seen = 1'b0;
    for (int row = stall_line; row < u_env.height && clean_end < 0; row++) begin
      if (sb.filled_in_row(eye, frame, row) != 0) filled_seen = 1'b1;
      else if (filled_seen)
        clean_end = stall_start + longint'((row + 1 - stall_line) * line_time());
    end
    for (int pair = stall_line / 2; pair < u_env.height / 2; pair++) begin
      if (pair_sample[eye].exists(pair)) begin
        begun.push_back(pair_sample[eye][pair]);
        continue;
      end
      judged_by  = next_sample(eye, pair, stall_start);
      first_slot = longint'(2 * pair) * u_env.width;
      next_slot  = slot_at(judged_by, stall_start);
      if (behind_sample < 0 || judged_by <= behind_sample) begin
        if (first_slot >= next_slot + 5 * u_env.width + QUEUED_PIXELS + SLOT_TOLERANCE)
          sb.error($sformatf(
                   "eye %0d rows %0d and %0d skipped on the flight measured in time, first slot %0d slots after the next slot at the latest",
                   eye,
                   2 * pair,
                   2 * pair + 1,
                   first_slot - next_slot
                   ));
      end
      if (clean_end >= 0 && begun.size() >= 2 && begun[begun.size()-2] >= clean_end &&
          first_slot > next_slot + SLOT_TOLERANCE)
        sb.error($sformatf(
                 "eye %0d rows %0d and %0d skipped after the eye was in time again, %0d slots before their first slot",
                 eye,
                 2 * pair,
                 2 * pair + 1,
                 first_slot - next_slot
                 ));
    end
    $display(
        "FIGURE eye %0d: first row pair begun after the stall at cycle %0d, in time again from cycle %0d",
        eye, behind_sample, clean_end);
  endfunction

  // ---------------------------------------------------------------------------
  // Underflow counters and events at the end of each frame
  // ---------------------------------------------------------------------------
  logic [31:0] counted[EYES] = '{default: 32'h0};

  task automatic check_frame_counts(input int frame);
    logic [31:0] status;
    logic [31:0] value;
    int          low;
    int          high;
    bit          raised;
    u_env.wait_line(u_env.height + 2);
    u_env.u_apb.read(REG_IRQ_STATUS, status);
    for (int e = 0; e < EYES; e++) begin
      low  = sb.underflow_cycles[e] + sb.background_slots[e];
      high = low + sb.background_either[e];
      u_env.read_counter(e ? COUNT_UNDERFLOW_RIGHT : COUNT_UNDERFLOW_LEFT, value);
      raised = status[IRQ_UNDERFLOW_LEFT+e];
      $display("FIGURE frame %0d eye %0d: %0d slots filled, UNDERFLOW counter %0d, event %0d",
               frame, e, sb.filled_in_frame(e, frame), value, raised);
      if (longint'(value) < low || longint'(value) > high)
        sb.error($sformatf(
                 "frame %0d eye %0d: UNDERFLOW counter %0d, the streams showed %0d to %0d filled slots",
                 frame,
                 e,
                 value,
                 low,
                 high
                 ));
      if (raised != (value != counted[e]))
        sb.error($sformatf(
                 "frame %0d eye %0d: UNDERFLOW event %0d with the counter moved by %0d",
                 frame,
                 e,
                 raised,
                 value - counted[e]
                 ));
      counted[e] = value;
    end
    u_env.u_apb.write(REG_IRQ_STATUS, status & UNDERFLOW_BITS);
  endtask

  // ---------------------------------------------------------------------------
  // Filled rows of a frame
  // ---------------------------------------------------------------------------
  function automatic bit pair_filled(input int eye, input int frame, input int row);
    return sb.filled_in_row(eye, frame, row) + sb.filled_in_row(eye, frame, row + 1) != 0;
  endfunction

  // First and last row with a filled slot, and the row pairs after the
  // first one that were produced whole
  function automatic void frame_rows(input int eye, input int frame, output int first,
                                     output int last, output int pairs_filled,
                                     output int pairs_whole_after);
    first = -1;
    last = -1;
    pairs_filled = 0;
    pairs_whole_after = 0;
    for (int row = 0; row < u_env.height; row++) begin
      if (sb.filled_in_row(eye, frame, row) != 0) begin
        if (first < 0) first = row;
        last = row;
      end
    end
    for (int row = 0; row < u_env.height; row += 2) begin
      if (pair_filled(eye, frame, row)) pairs_filled++;
      else if (first >= 0 && row > first) pairs_whole_after++;
    end
  endfunction

  function automatic void check_clean(input int frame, input string why);
    int first, last, pairs_filled, pairs_whole_after;
    for (int e = 0; e < EYES; e++) begin
      frame_rows(e, frame, first, last, pairs_filled, pairs_whole_after);
      if (first >= 0)
        sb.error($sformatf(
                 "frame %0d eye %0d, %s: %0d slots filled from row %0d",
                 frame,
                 e,
                 why,
                 sb.filled_in_frame(
                     e, frame
                 ),
                 first
                 ));
    end
  endfunction

  // First filled slot of a frame against the model
  function automatic void report_first_filled(input int eye, input int frame);
    slv_tb_rowpair rp;
    longint        key;
    int            row;
    int            col;
    key = longint'(frame) * 2 + eye;
    if (!sb.first_filled.exists(key)) return;
    row = sb.first_filled[key] / 4096;
    col = sb.first_filled[key] % 4096;
    rp  = sb.get_rowpair(eye, frame, row & ~1);
    if (rp == null) return;
    $display("FIGURE frame %0d eye %0d: first filled slot (%0d, %0d), model 0x%08h, stream 0x%08h",
             frame, eye, col, row, rp.pixel[(row%2)*rp.width+col], sb.frame_cfg[frame].background);
  endfunction

  // A stall that began at the strobe of line stall_line must leave rows
  // before it alone, make pairs_late row pairs late, and leave a row pair
  // in time after it, unless it outlasts the first slot of the frame's last
  // row pair
  function automatic void check_stall_frame(input int frame, input longint stall_start,
                                            input longint stall_end);
    int first, last, pairs_filled, pairs_whole_after;
    int recovered;
    int bound;
    bit outlasts;
    bound = skip_bound(stall_start, stall_line, stall_end);
    outlasts = stall_end >= stall_start + longint'((u_env.height - 2 - stall_line) * line_time());
    if (outlasts)
      $display(
          "FIGURE the stall outlasts the last row pair's first slot, no recovery within the frame is required"
      );
    for (int e = 0; e < EYES; e++) begin
      frame_rows(e, frame, first, last, pairs_filled, pairs_whole_after);
      recovered = (last < 0) ? -1 : (last | 1) + 1;
      $display(
          "FIGURE frame %0d eye %0d: rows %0d to %0d filled in %0d row pairs, in time again from row %0d (skip of passed row pairs: row %0d at the latest)",
          frame, e, first, last, pairs_filled, recovered, bound);
      if (end_row >= 0)
        $display(
            "FIGURE frame %0d eye %0d: %0d slots of rows %0d and %0d filled",
            frame,
            e,
            sb.filled_in_row(
                e, frame, end_row
            ) + sb.filled_in_row(
                e, frame, end_row + 1
            ),
            end_row,
            end_row + 1
        );
      if (pairs_filled < pairs_late)
        sb.error($sformatf(
                 "frame %0d eye %0d: %0d row pairs filled, the stall made fewer than %0d late",
                 frame,
                 e,
                 pairs_filled,
                 pairs_late
                 ));
      if (first >= 0 && first < stall_line)
        sb.error($sformatf(
                 "frame %0d eye %0d: row %0d filled, before the stall began at line %0d",
                 frame,
                 e,
                 first,
                 stall_line
                 ));
      report_first_filled(e, frame);
      report_pairs(e, stall_start, stall_end, (recovered < 0) ? last : recovered + 4);
      check_skip_rule(e, frame, stall_start, stall_end);
      if (recovered >= u_env.height && !outlasts)
        sb.error($sformatf(
                 "frame %0d eye %0d: slots filled up to row %0d, no row pair after the stall came in time",
                 frame,
                 e,
                 last
                 ));
    end
  endfunction

  // Under overload every frame must underflow and still produce whole row
  // pairs after its first late one
  function automatic void check_overload_frame(input int frame);
    int first, last, pairs_filled, pairs_whole_after;
    for (int e = 0; e < EYES; e++) begin
      frame_rows(e, frame, first, last, pairs_filled, pairs_whole_after);
      $display(
          "FIGURE frame %0d eye %0d overloaded: %0d slots filled in %0d row pairs from row %0d, %0d whole row pairs after it",
          frame, e, sb.filled_in_frame(e, frame), pairs_filled, first, pairs_whole_after);
      report_first_filled(e, frame);
      if (first < 0)
        sb.error($sformatf(
                 "frame %0d eye %0d: no slot filled, the load did not overload the bus", frame, e));
      else if (pairs_whole_after == 0)
        sb.error($sformatf(
                 "frame %0d eye %0d: no row pair produced whole after row %0d, the frame was lost once behind",
                 frame,
                 e,
                 first
                 ));
    end
  endfunction

  // Boundaries of produced frames within a window, the most late slices
  // that the window can hold
  function automatic int boundaries_within(input longint from, input longint last_cycle);
    longint key;
    int     count;
    count = 0;
    if (sb.slice_boundary.first(key)) begin
      do begin if (sb.slice_boundary[key] >= from && sb.slice_boundary[key] <= last_cycle) count++;
          end while (sb.slice_boundary.next(key));
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // Three random panels in front of an opaque backdrop that fills the view,
  // so that no expected pixel is the background and every filled slot is
  // told apart. Four layers per cell at most, so nothing is dropped. The
  // backdrop has about one level-0 texel per pixel, which loads the bus
  // evenly over the frame.
  task automatic build_scene();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'($urandom));
    u_env.write_layer(0, u_env.quad(
                      pose_facing(3.5, 0.0, 0.0, 0.0, 0.0, 0.0), 16.0, 16.0, 512, 512, 199));
    for (int n = 1; n <= PANELS; n++)
      u_env.write_layer(n * (MAX_LAYERS / 4) + int'($urandom % (MAX_LAYERS / 4)), u_env.random_quad(
                        30 + n));
    u_env.commit();
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
  endtask

  // ---------------------------------------------------------------------------
  // Stop and final counters
  // ---------------------------------------------------------------------------
  // ENABLE falls in the middle of the last produced frame, whose counts are
  // read in its blanking
  task automatic stop_after(input int frame);
    u_env.wait_line(u_env.height / 2);
    u_env.enable(1'b0);
    check_frame_counts(frame);
    u_env.wait_line(0);
    u_env.wait_line(4);
  endtask

  task automatic check_final_counters(input int late_slices_most, input int timing_errors_most);
    u_env.expect_counter(COUNT_FRAMES, sb.expect_frames, sb.expect_frames);
    u_env.expect_counter(COUNT_LATE_POSES, sb.expect_late_poses,
                         sb.expect_late_poses + sb.idle_boundaries);
    u_env.expect_counter(COUNT_LATE_SLICES, 0, late_slices_most);
    for (int e = 0; e < EYES; e++) begin
      u_env.expect_counter(e ? COUNT_DROPS_RIGHT : COUNT_DROPS_LEFT, sb.expect_drops_low[e],
                           sb.expect_drops_high[e]);
      u_env.expect_counter(
          e ? COUNT_UNDERFLOW_RIGHT : COUNT_UNDERFLOW_LEFT,
          sb.underflow_cycles[e] + sb.background_slots[e],
          sb.underflow_cycles[e] + sb.background_slots[e] + sb.background_either[e]);
    end
    u_env.expect_counter(COUNT_AXI_ERRORS, sb.expect_axi_errors, sb.expect_axi_errors);
    u_env.expect_counter(COUNT_TIMING_ERRORS, 0, timing_errors_most);
    u_env.expect_counter(COUNT_PROTOCOL_ERRORS, sb.expect_protocol_errors,
                         sb.expect_protocol_errors);
  endtask

  // ---------------------------------------------------------------------------
  // One stall in the middle of a frame
  // ---------------------------------------------------------------------------
  task automatic run_stall();
    int     frame;
    longint stall_start;
    longint stall_end;
    u_env.start();
    u_env.wait_frames(1);
    frame   = u_env.line_frame;

    // A stall that ends a few cycles from the first slot of a given row is
    // placed from the display's slot rate, which is exact to a cycle
    tracing = 1'b1;
    u_env.wait_line(stall_line);
    stall_start = sb.cycle;
    stall_end   = stall_start + stall_cycles;
    if (end_row >= 0)
      stall_end = stall_start + longint'($floor(
          (end_row - stall_line) * line_time() + 0.5
      )) + end_offset;
    if (stall_address) u_env.u_mem.ar_pause_until = stall_end;
    else u_env.u_mem.pause_until = stall_end;
    $display("FIGURE %s withheld from line %0d for %0d cycles",
             stall_address ? "ARREADY" : "R data", stall_line, stall_end - stall_start);

    u_env.wait_line(u_env.height);
    tracing = 1'b0;
    check_frame_counts(frame);
    stop_after(frame + 1);
    check_stall_frame(frame, stall_start, stall_end);
    check_clean(frame + 1, "the frame after the stall");
    check_final_counters(boundaries_within(stall_start, stall_end + 32 * longint'(line_time())), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Two frames of overload, then the usual memory
  // ---------------------------------------------------------------------------
  task automatic run_overload();
    int     frame;
    longint load_start;
    longint load_end;
    longint beats_before;
    real    demand;
    real    capacity;

    // Reads at the top latency with most of the bus withheld
    u_env.u_mem.latency_min = 425;
    u_env.u_mem.latency_max = 425;
    u_env.u_mem.ar_stall_percent = overload_ar_stall;
    u_env.u_mem.r_gap_percent = overload_r_gap;
    $display("FIGURE overload: latency 425, AR ready withheld %0d%%, R idle %0d%% of cycles",
             overload_ar_stall, overload_r_gap);
    load_start = sb.cycle;
    u_env.start();
    u_env.wait_frames(1);
    frame = u_env.line_frame;
    check_frame_counts(frame);
    u_env.wait_frames(1);

    // Load drops at the take point of the third frame
    u_env.wait_line(u_env.height);
    load_end = sb.cycle;
    u_env.u_mem.latency_min = 100;
    u_env.u_mem.ar_stall_percent = 0;
    u_env.u_mem.r_gap_percent = 0;
    check_frame_counts(frame + 1);
    beats_before = u_env.u_mem.beats;
    stop_after(frame + 2);

    // The scene's own demand, read in the frame after the load dropped,
    // must exceed what the withheld bus carried
    demand   = 32.0 * (u_env.u_mem.beats - beats_before) / (u_env.u_display.v_total * line_time());
    capacity = 32.0 * (100 - overload_r_gap) / 100.0;
    $display("FIGURE scene demand %0.2f bytes per cycle, overloaded bus %0.2f bytes per cycle",
             demand, capacity);
    if (demand <= capacity)
      sb.error($sformatf(
               "the scene needs %0.2f bytes per cycle, which the overloaded bus carries", demand));
    check_overload_frame(frame);
    check_overload_frame(frame + 1);
    check_clean(frame + 2, "the frame after the load dropped");

    // Backpressure beyond the 425 cycles of the take's budget may delay the
    // take of the two frames that start under it
    check_final_counters(boundaries_within(load_start, load_end + 32 * longint'(line_time())), 2);
  endtask

  initial begin
    u_env.reset_all();
    build_scene();
    if (overload) run_overload();
    else run_stall();
    sb.check_accuracy(u_env.width * u_env.height);
    u_env.finish();
  end

endmodule
