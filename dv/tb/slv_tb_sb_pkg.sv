// =============================================================================
// slv_tb_sb_pkg.sv : frame bookkeeping, checks and figures
// =============================================================================

package slv_tb_sb_pkg;

  import slv_pkg::*;
  import slv_tb_pkg::*;

  // The probed lane sample carries its texel fraction in FRAC_W bits, which
  // are read at their own weight and compared with the model's position
  localparam real SAMPLE_ONE = real'(1 << FRAC_W);

  typedef enum int {
    MODE_IDLE     = 0,
    MODE_PRODUCED = 1,
    MODE_IGNORE   = 2,
    MODE_EITHER   = 3
  } tb_frame_mode_e;

  // ENABLE reaches the core through a synchronizer after the APB write, so
  // the take starts up to this many core cycles after the scoreboard sees it
  localparam int TAKE_CROSSING = 16;

  class slv_tb_scoreboard;

    // -------------------------------------------------------------------------
    // Environment
    // -------------------------------------------------------------------------
    slv_tb_memory          memory;
    slv_tb_model           model;
    int                    max_layers;
    int                    lanes;
    string                 test_name;
    int                    errors;
    int                    error_limit;
    bit                    trace;
    longint                cycle;

    // Register images as software wrote them
    logic           [31:0] pending                  [REG_WORDS];
    logic           [31:0] committed                [REG_WORDS];
    bit                    enable;

    // -------------------------------------------------------------------------
    // Frames and slices
    // -------------------------------------------------------------------------
    slv_tb_cfg             timing;
    slv_tb_cfg             frame_cfg[int];
    tb_frame_mode_e        frame_mode[int];
    bit                    running;
    bit                    core_in_reset;

    // The engine runs on to the next slice 0 boundary, where it stops because
    // no take armed that frame
    bit                    stopping;
    int                    display_frame;
    int                    display_line;
    int                    line_cycles;
    longint                last_line_start;
    longint                boundary_cycle;
    int                    boundary_frame;
    int                    boundary_slice;
    longint                take_cycle;
    int                    take_frame;

    // A frame whose production after an immediate take is left to its slice 0
    // window, and the slice pose held before that window
    int                    settled_frame;
    tb_pose_t              held_before_window;

    // The active copy changes when an immediate take completes, some hundred
    // cycles after ENABLE, so the old background stays valid for a line
    logic           [29:0] old_background;
    int                    old_background_lines;

    // Pose port
    tb_pose_t              latched;
    tb_pose_t              offered;
    longint                offered_cycle;
    bit                    offered_valid;
    tb_pose_t              slice_pose[longint];
    longint                slice_handshake[longint];
    longint                slice_boundary[longint];
    longint                ready_first;
    longint                ready_last;
    int                    ready_count;
    int                    handshake_count;
    longint                handshake_first;
    longint                stray_handshakes;

    slv_tb_rowpair         rowpair[longint];
    bit                    binned[longint];

    // -------------------------------------------------------------------------
    // Expected counters, as ranges where the specification leaves room
    // -------------------------------------------------------------------------
    int                    expect_frames;
    int                    expect_late_poses;
    int                    idle_boundaries;
    int                    expect_drops_low         [        2];
    int                    expect_drops_high        [        2];
    int                    expect_axi_errors;
    int                    expect_protocol_errors;
    int                    underflow_cycles         [        2];
    int                    background_slots         [        2];
    int                    background_either        [        2];

    // Slots filled with the background, per frame and eye and per row, and
    // the first such slot of each frame and eye as row * 4096 + column
    int                    frame_filled[longint];
    int                    row_filled[longint];
    int                    first_filled[longint];

    // -------------------------------------------------------------------------
    // Figures
    // -------------------------------------------------------------------------
    longint                pixels_checked;
    longint                pixels_within_one;
    longint                pixels_ambiguous;
    int                    largest_error;
    longint                samples_checked;
    longint                samples_unplaced;
    longint                level_mismatches;
    real                   largest_texel_error;
    bit                    compare_pixels;
    bit                    compare_samples;
    int                    details_printed;
    int                    largest_pose_latency;
    int                    largest_eye_pose_latency [        2];
    int                    largest_lead;
    int                    smallest_lead;
    int                    smallest_pose_latency;
    int                    pose_latency_count;
    longint                produced_slots;
    longint                produced_cycles;

    function new(input int layers, input int lane_count, input string name);
      memory = new();
      model = new(memory, layers);
      max_layers = layers;
      lanes = lane_count;
      test_name = name;
      trace = $test$plusargs("sb_trace");
      errors = 0;
      error_limit = 8;
      stray_handshakes = 0;
      cycle = 0;
      enable = 0;
      reset_images();
      reset_core_state();
      display_frame = 0;
      display_line = 0;
      line_cycles = 0;
      last_line_start = -1;
      pixels_checked = 0;
      pixels_within_one = 0;
      pixels_ambiguous = 0;
      largest_error = 0;
      samples_checked = 0;
      samples_unplaced = 0;
      level_mismatches = 0;
      largest_texel_error = 0.0;
      compare_pixels = 1;
      compare_samples = 1;
      details_printed = 0;
      clear_latency();
      produced_slots  = 0;
      produced_cycles = 0;
    endfunction

    int cover_count[string];

    // Lane samples by format and alpha mode, counted without a name per sample
    int sample_kinds[4][2][2];

    function void mark(input string name);
      if (cover_count.exists(name)) cover_count[name]++;
      else cover_count[name] = 1;
    endfunction

    function void report_cover();
      string label;
      foreach (sample_kinds[format, straight, alpha]) begin
        if (sample_kinds[format][straight][alpha] == 0) continue;
        label = $sformatf("sample of format %0d, straight %0d, texture alpha %0d", format, straight,
                          alpha);
        cover_count[label] = sample_kinds[format][straight][alpha];
      end
      foreach (cover_count[name]) $display("COVER %-44s %0d", name, cover_count[name]);
    endfunction

    function void clear_latency();
      largest_pose_latency = 0;
      largest_eye_pose_latency = '{0, 0};
      smallest_pose_latency = 1 << 30;
      largest_lead = 0;
      smallest_lead = 1 << 30;
      pose_latency_count = 0;
    endfunction

    // Each kind of error prints its first few, so one fault cannot hide another
    int error_kind[string];

    function void error(input string message, input string kind = "");
      string key;
      key = kind;
      if (kind == "") begin
        for (int k = 0; k < message.len() && key.len() < 40; k++) begin
          if (message[k] < "0" || message[k] > "9") key = {key, string'(message[k])};
        end
      end
      errors++;
      if (error_kind.exists(key)) error_kind[key]++;
      else error_kind[key] = 1;
      if (error_kind[key] <= error_limit) $display("ERROR %0t: %s", $time, message);
      if (error_kind[key] == error_limit)
        $display("ERROR %0t: further errors of this kind are counted only", $time);
    endfunction

    // -------------------------------------------------------------------------
    // Register images
    // -------------------------------------------------------------------------
    function void reset_images();
      foreach (pending[k]) pending[k] = 32'h0;
      pending[REG_DISPLAY_SIZE/4] = 32'h0100_0100;
      pending[REG_V_TOTAL/4] = 32'h12C;
      pending[REG_LEAD_LINES/4] = 32'd2;
      pending[REG_POSE_WINDOW/4] = 32'd400;
      committed = pending;
      enable = 0;
    endfunction

    function bit shadowed(input int word);
      return (word >= REG_DISPLAY_SIZE / 4 && word < REG_COUNTER_BASE / 4)
          || (word >= REG_LAYER_BASE / 4);
    endfunction

    function void apb_written(input int address, input logic [31:0] data, input logic [3:0] strobe);
      int word;
      word = address / 4;
      if (address == REG_COMMIT) begin
        if (data[0] && strobe[0]) committed = pending;
        return;
      end
      if (address == REG_CTRL && strobe[0]) begin
        set_enable(data[0]);
        return;
      end
      if (!shadowed(word) || word >= REG_WORDS) return;
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) pending[word][8*b+:8] = data[8*b+:8];
      end
    endfunction

    // -------------------------------------------------------------------------
    // Engine state
    // -------------------------------------------------------------------------
    function void reset_core_state();
      running = 0;
      stopping = 0;
      core_in_reset = 0;
      latched = pose_identity();
      offered_valid = 0;
      boundary_cycle = -1;
      ready_first = -1;
      ready_last = -1;
      ready_count = 0;
      handshake_count = 0;
      handshake_first = -1;
      take_cycle = -1;
      take_frame = -1;
      settled_frame = -1;
      expect_frames = 0;
      expect_late_poses = 0;
      idle_boundaries = 0;
      expect_axi_errors = 0;
      expect_protocol_errors = 0;
      for (int e = 0; e < 2; e++) begin
        expect_drops_low[e]  = 0;
        expect_drops_high[e] = 0;
        underflow_cycles[e]  = 0;
        background_slots[e]  = 0;
        background_either[e] = 0;
      end
      // The active copy leaves reset with the registers' reset values, so the
      // streams show background 0 until the first take
      timing = new();
      timing.decode(committed, max_layers);
      timing.background = '0;
      old_background_lines = 0;
    endfunction

    function void set_enable(input bit value);
      if (value && !enable && !running && !core_in_reset) take_now();
      enable = value;
    endfunction

    // Slack of a window's first cycle, which is placed from measured line
    // lengths when it begins before its boundary's own line start
    function int window_slack(input slv_tb_cfg cfg, input int line_length);
      if (cfg.lead_cycles >= cfg.pose_window) return 0;
      if (line_length <= 0) return 2;
      return 1 + (cfg.pose_window - cfg.lead_cycles + line_length - 1) / line_length;
    endfunction

    // First cycle of slice 0's window of the next frame, or its boundary at
    // POSE_WINDOW 0, as seen from the last line start. The spread covers a
    // cycle per line of N_S or N_S + 1 and the window's own placement slack.
    // It returns 0 once the display has passed the boundary's line.
    function bit window_opening(input slv_tb_cfg cfg, output longint opening, output int spread);
      int lines_left;
      lines_left = (cfg.v_total - cfg.lead_lines) - display_line;
      opening = -1;
      spread = 0;
      if (line_cycles <= 0 || lines_left < 0) return 0;
      opening = last_line_start + longint'(lines_left) * line_cycles + cfg.lead_cycles
          - cfg.pose_window;
      spread = lines_left + window_slack(cfg, line_cycles) + 1;
      return 1;
    endfunction

    // Immediate take, at ENABLE or at the end of a core reset. The next frame
    // is produced if the take's work ends before its slice 0 window opens.
    // The work ends after the take and at most TAKE_CROSSING + T_TAKE cycles
    // later, so between these bounds the window itself shows the outcome.
    // Produced or skipped, that frame's own take point at line H takes the
    // frame after it from the committed copy of that moment.
    function void take_now();
      slv_tb_cfg cfg;
      longint    opening;
      longint    distance;
      int        spread;
      bit        ahead;
      cfg = new();
      cfg.decode(committed, max_layers);
      old_background = timing.background;
      old_background_lines = 2;
      timing = cfg;
      running = 1;
      expect_frames++;
      take_cycle = cycle;
      take_frame = display_frame;
      if (trace)
        $display(
            "TRACE %0d: immediate take at line %0d of frame %0d", cycle, display_line, display_frame
        );
      ahead = window_opening(cfg, opening, spread);
      distance = opening - cycle;
      frame_mode.delete(display_frame + 2);
      frame_cfg.delete(display_frame + 2);
      if (line_cycles <= 0) begin
        frame_mode[display_frame+1] = MODE_IGNORE;
      end else if (ahead && distance > T_TAKE + TAKE_CROSSING + spread) begin
        frame_cfg[display_frame+1]  = cfg;
        frame_mode[display_frame+1] = MODE_PRODUCED;
      end else if (ahead && distance + spread > 0) begin
        frame_cfg[display_frame+1]  = cfg;
        frame_mode[display_frame+1] = MODE_EITHER;
      end else begin
        skip_frame(display_frame + 1, cfg);
      end
      if (trace)
        $display(
            "TRACE %0d: frame %0d %s after the immediate take",
            cycle,
            display_frame + 1,
            mode_of(
                display_frame + 1
            ).name()
        );
    endfunction

    // A skipped frame keeps the copy of the take that passed it over, so the
    // take point before it takes nothing and a discard still finds the take
    function void skip_frame(input int frame, input slv_tb_cfg cfg);
      frame_cfg[frame]  = cfg;
      frame_mode[frame] = MODE_IDLE;
    endfunction

    // At slice 0's boundary of a frame left to its window. An open window
    // means the frame is produced and no window means it is skipped. Either
    // way the next frame starts from the take at this frame's take point.
    function void settle_take(input bit opened);
      int frame;
      frame = boundary_frame;
      if (trace)
        $display("TRACE %0d: frame %0d left to its window, opened %0d", cycle, frame, opened);
      if (opened) begin
        frame_mode[frame] = MODE_PRODUCED;
        settled_frame = frame;
        held_before_window = latched;
        mark("take near the window, frame produced");
      end else begin
        skip_frame(frame, frame_cfg[frame]);
        mark("take near the window, frame skipped");
      end
    endfunction

    // A later slice of that frame must open its window too. Where it does not,
    // the frame is not produced, so the pose handed over in slice 0's window
    // is dropped and its pixels are no longer predicted.
    function void confirm_take();
      if (settled_frame != boundary_frame) begin
        if (boundary_slice == 0) settled_frame = -1;
        return;
      end
      if (boundary_slice == 0) return;
      settled_frame = -1;
      if (ready_count > 0) return;
      error($sformatf(
            "frame %0d opened slice 0's window after a take near it, but no window before slice %0d's boundary %0d, so it is not produced",
            boundary_frame,
            boundary_slice,
            cycle
            ), "window of a frame not produced after a take");
      latched = held_before_window;
      frame_mode[boundary_frame] = MODE_IGNORE;
    endfunction

    function void core_reset(input bit asserted);
      if (asserted) begin
        reset_core_state();
        core_in_reset = 1;
        frame_mode[display_frame] = MODE_IGNORE;
        frame_mode[display_frame+1] = MODE_IGNORE;
        frame_mode.delete(display_frame + 2);
        rowpair.delete();
        binned.delete();
      end else begin
        core_in_reset = 0;
        if (enable) take_now();
      end
    endfunction

    function void apb_reset();
      reset_images();
    endfunction

    // A take discarded or cancelled by an APB reset: the next frame is not
    // produced from it. A stopped engine stays stopped, and one that produces
    // the frame before runs on to that frame's next slice 0 boundary.
    function void discard_take(input int frame);
      if (frame_cfg.exists(frame)) expect_frames--;
      frame_mode[frame] = MODE_IDLE;
      frame_cfg.delete(frame);
      if (running && mode_of(frame - 1) == MODE_PRODUCED && display_frame == frame - 1) begin
        stopping = 1;
      end else begin
        running  = 0;
        stopping = 0;
      end
    endfunction

    // Slice 0's boundary of a frame that no take armed stops the engine. With
    // ENABLE high by then, even if it was written again after an APB reset,
    // the engine takes the committed copy at once. That take comes after the
    // frame's window has begun, so the frame is skipped.
    function void stop_at_boundary();
      if (!stopping) return;
      stopping = 0;
      running  = 0;
      if (trace)
        $display(
            "TRACE %0d: engine stops at slice 0's boundary of frame %0d, enable %0d",
            cycle,
            boundary_frame,
            enable
        );
      if (!enable) return;
      take_now();
      skip_frame(boundary_frame, timing);
      mark("take at once where the engine stops");
    endfunction

    function tb_frame_mode_e mode_of(input int frame);
      if (!frame_mode.exists(frame)) return MODE_IDLE;
      return frame_mode[frame];
    endfunction

    // -------------------------------------------------------------------------
    // Display events
    // -------------------------------------------------------------------------
    function void line_start(input int frame, input int line);
      int        slice_line;
      slv_tb_cfg cfg;
      if (last_line_start >= 0) line_cycles = int'(cycle - last_line_start);
      last_line_start = cycle;
      display_frame = frame;
      display_line = line;
      if (old_background_lines > 0) old_background_lines--;
      if (line == 0) begin
        if (mode_of(frame) == MODE_PRODUCED && frame_cfg.exists(frame)) timing = frame_cfg[frame];
        retire(frame - 1);
      end

      // Take point of the next frame
      if (trace && line == timing.height)
        $display(
            "TRACE %0d: line %0d of frame %0d, running %0d, enable %0d, next frame %s",
            cycle,
            line,
            frame,
            running,
            enable,
            mode_of(
                frame + 1
            ).name()
        );
      if (line == timing.height && running && !core_in_reset) begin
        if (mode_of(frame + 1) == MODE_IDLE && !frame_cfg.exists(frame + 1)) begin
          if (enable) begin
            cfg = new();
            cfg.decode(committed, max_layers);
            frame_cfg[frame+1]  = cfg;
            frame_mode[frame+1] = MODE_PRODUCED;
            expect_frames++;
            if (trace)
              $display("TRACE %0d: take for frame %0d at line %0d", cycle, frame + 1, line);
            if (mode_of(frame) != MODE_PRODUCED)
              mark("take at the take point of a frame not produced");
          end else if (mode_of(frame) == MODE_IDLE) begin
            running = 0;
          end else begin
            stopping = 1;
          end
        end
      end

      // Slice boundaries. A display still in a longer mode than the copy
      // strobes lines past V_TOTAL, and none of them holds a boundary.
      slice_line = (line + timing.lead_lines) % timing.v_total;
      if (slice_line % 32 == 0 && slice_line < timing.height && line < timing.v_total
          && !core_in_reset) begin
        boundary_cycle = cycle + timing.lead_cycles;
        boundary_slice = slice_line / 32;
        boundary_frame = (line >= timing.height || line + timing.lead_lines >= timing.v_total)
            ? frame + 1 : frame;
      end
    endfunction

    function void retire(input int frame);
      longint key;
      longint doomed[$];
      if (rowpair.first(key)) begin
        do begin if (rowpair[key].frame < frame) doomed.push_back(key);
            end while (rowpair.next(key));
      end
      foreach (doomed[k]) rowpair.delete(doomed[k]);
      model.retire(frame);
    endfunction

    // One core cycle of the pose port, before the boundary check
    function void pose_cycle(input bit valid, input bit ready, input slv_pose_t data);
      if (ready === 1'b1) begin
        if (ready_first < 0) ready_first = cycle;
        ready_last = cycle;
        ready_count++;
      end
      if (valid === 1'b1 && ready === 1'b1) begin
        if (offered_valid) mark("second pose in one window");
        if (handshake_first < 0) handshake_first = cycle;
        handshake_count++;
        offered = pose_from_bits(data);
        offered_cycle = cycle;
        offered_valid = 1;
      end
      if (cycle == boundary_cycle) boundary();
    endfunction

    function void boundary();
      longint key;
      int     window;
      int     slack;
      bit     checked;
      bit     skipped;
      key = longint'(boundary_frame) * 64 + boundary_slice;
      window = timing.pose_window;
      if (mode_of(boundary_frame) == MODE_EITHER) settle_take(ready_count > 0);
      else confirm_take();
      checked = (mode_of(boundary_frame) == MODE_PRODUCED);
      skipped = (mode_of(boundary_frame) == MODE_IDLE);
      // A window that opens before its line start is placed from the
      // measured line lengths, which the display's fractional slots make
      // vary by a cycle. Its first cycle may come a cycle earlier for each
      // line start inside it, and later until the shorter length has been
      // measured, so either way by up to one cycle more than that count.
      slack   = window_slack(timing, line_cycles);
      if (checked && running) begin
        if (ready_last != cycle - 1 || ready_first < cycle - window - slack
            || ready_first > cycle - window + slack || ready_count != cycle - ready_first)
          error($sformatf(
                "pose window of frame %0d slice %0d: ready for %0d cycles from %0d to %0d, expected %0d cycles from %0d to %0d",
                boundary_frame,
                boundary_slice,
                ready_count,
                ready_first,
                ready_last,
                window,
                cycle - window,
                cycle - 1
                ));
      end

      // No window opens for a frame that is not produced, so a pose handed
      // over there is an error and is dropped
      if (skipped && ready_count > 0)
        error($sformatf(
              "pose_ready high for %0d cycles from %0d to %0d before boundary %0d of frame %0d slice %0d, a frame that is not produced",
              ready_count,
              ready_first,
              ready_last,
              cycle,
              boundary_frame,
              boundary_slice
              ), "pose window of a frame not produced");
      if (skipped && handshake_count > 0) begin
        stray_handshakes += handshake_count;
        error($sformatf(
              "%0d poses handed over from cycle %0d before boundary %0d of frame %0d slice %0d, a frame that is not produced",
              handshake_count,
              handshake_first,
              cycle,
              boundary_frame,
              boundary_slice
              ), "pose handed over in a frame not produced");
      end
      if (offered_valid && !skipped) begin
        latched = offered;
        slice_handshake[key] = offered_cycle;
      end else begin
        slice_handshake[key] = -1;
        if (checked) begin
          expect_late_poses++;
          mark("late pose");
        end else begin
          idle_boundaries++;
        end
      end
      slice_pose[key] = latched;
      slice_boundary[key] = cycle;
      offered_valid = 0;
      ready_first = -1;
      ready_last = -1;
      ready_count = 0;
      handshake_count = 0;
      handshake_first = -1;
      if (boundary_slice == 0) stop_at_boundary();
    endfunction

    // With the engine stopped no window may open after the last boundary
    function void check_pose_stopped();
      if (!running && !core_in_reset && ready_count > 0)
        error($sformatf(
              "pose_ready high for %0d cycles from %0d to %0d with the engine stopped",
              ready_count,
              ready_first,
              ready_last
              ));
    endfunction

    // -------------------------------------------------------------------------
    // Expected row pairs
    // -------------------------------------------------------------------------
    function slv_tb_rowpair get_rowpair(input int eye, input int frame, input int top_row);
      longint key;
      longint slice_key;
      longint bin_key;
      int low, high;
      key = (longint'(frame) * 2 + eye) * 4096 + top_row;
      if (rowpair.exists(key)) return rowpair[key];
      if (!frame_cfg.exists(frame)) return null;
      slice_key = longint'(frame) * 64 + top_row / 32;
      if (!slice_pose.exists(slice_key)) return null;
      bin_key = slice_key * 2 + eye;
      if (!binned.exists(bin_key)) begin
        model.bin_slice(frame_cfg[frame], slice_pose[slice_key], eye, frame, top_row / 32, low,
                        high);
        if (high > 0) mark("layer dropped in a slice");
        expect_drops_low[eye] += low;
        expect_drops_high[eye] += high;
        binned[bin_key] = 1;
      end
      rowpair[key] =
          model.row_pair(frame_cfg[frame], slice_pose[slice_key], eye, frame, top_row & ~1);
      return rowpair[key];
    endfunction

    // -------------------------------------------------------------------------
    // Stream checks
    // -------------------------------------------------------------------------
    function void note_filled(input int eye, input int frame, input int row, input int col);
      longint key;
      key = longint'(frame) * 2 + eye;
      if (!first_filled.exists(key)) first_filled[key] = row * 4096 + col;
      if (frame_filled.exists(key)) frame_filled[key]++;
      else frame_filled[key] = 1;
      key = key * 4096 + row;
      if (row_filled.exists(key)) row_filled[key]++;
      else row_filled[key] = 1;
    endfunction

    // Slots filled with the background, per produced frame and eye
    function void report_filled();
      longint key;
      if (!frame_filled.first(key)) return;
      do
      $display(
          "FIGURE frame %0d eye %0d: %0d slots filled, the first at (%0d, %0d)",
          key / 2,
          key % 2,
          frame_filled[key],
          first_filled[key] % 4096,
          first_filled[key] / 4096
      );
      while (frame_filled.next(
          key
      ));
    endfunction

    function int filled_in_frame(input int eye, input int frame);
      longint key;
      key = longint'(frame) * 2 + eye;
      return frame_filled.exists(key) ? frame_filled[key] : 0;
    endfunction

    function int filled_in_row(input int eye, input int frame, input int row);
      longint key;
      key = (longint'(frame) * 2 + eye) * 4096 + row;
      return row_filled.exists(key) ? row_filled[key] : 0;
    endfunction

    function int channel_error(input logic [29:0] a, input logic [29:0] b);
      return pixel_error(a, b);
    endfunction

    // One transferred pixel, returns 1 when it may be an underflow fill
    function void pixel(input int eye, input int frame, input int row, input int col,
                        input logic [31:0] data, input bit underflow, inout bit in_run,
                        input longint transfer_cycle);
      slv_tb_rowpair         rp;
      tb_frame_mode_e        mode;
      logic           [29:0] background;
      int                    index;
      logic           [29:0] nearest;
      int                    best;
      longint                key;
      mode = mode_of(frame);
      if (mode == MODE_IGNORE) return;
      if (data[31:30] !== 2'b00)
        error($sformatf("eye %0d pixel (%0d, %0d): TDATA[31:30] set", eye, col, row));
      if (mode == MODE_IDLE) begin
        if (data[29:0] !== timing.background
            && !(old_background_lines > 0 && data[29:0] === old_background))
          error($sformatf(
                "eye %0d frame %0d pixel (%0d, %0d): 0x%08h in a frame not produced, expected background 0x%08h",
                eye,
                frame,
                col,
                row,
                data,
                timing.background
                ));
        return;
      end

      produced_slots++;
      background = frame_cfg[frame].background;
      rp = get_rowpair(eye, frame, row & ~1);
      if (rp == null) begin
        error($sformatf(
              "eye %0d frame %0d row %0d: no slice pose was latched for it", eye, frame, row));
        return;
      end
      index = (row % 2) * rp.width + col;

      // Underflow fills
      if (underflow) begin
        mark("underflow slot");
        underflow_cycles[eye]++;
        note_filled(eye, frame, row, col);
        in_run = 1;
        if (data[29:0] !== background)
          error($sformatf(
                "eye %0d frame %0d pixel (%0d, %0d): underflow slot carries 0x%08h, not the background",
                eye,
                frame,
                col,
                row,
                data
                ));
        return;
      end
      if (in_run) begin
        if (data[29:0] === background) begin
          if (rp.pixel[index] === background) begin
            background_either[eye]++;
          end else begin
            background_slots[eye]++;
            note_filled(eye, frame, row, col);
          end
          return;
        end
        in_run = 0;
      end

      // Pose latency at the first pixel of each slice
      if (col == 0 && row % 32 == 0) begin
        key = longint'(frame) * 64 + row / 32;
        if (slice_handshake.exists(key) && slice_handshake[key] >= 0) begin
          best = int'(transfer_cycle - slice_handshake[key]);
          pose_latency_count++;
          if (best > largest_pose_latency) largest_pose_latency = best;
          if (best > largest_eye_pose_latency[eye]) largest_eye_pose_latency[eye] = best;
          if (best < smallest_pose_latency) smallest_pose_latency = best;
          best = int'(transfer_cycle - slice_boundary[key]);
          if (best > largest_lead) largest_lead = best;
          if (best < smallest_lead) smallest_lead = best;
        end
      end
      if (!compare_pixels) return;

      best = rp.closest(index, data[29:0], nearest);
      pixels_checked++;
      if (rp.ambiguous[index]) pixels_ambiguous++;
      if (best <= 1) pixels_within_one++;
      if (best > largest_error) largest_error = best;
      if (best > 3)
        error($sformatf(
              "eye %0d frame %0d pixel (%0d, %0d): got 0x%08h, expected 0x%08h (or 0x%08h), off by %0d",
              eye,
              frame,
              col,
              row,
              data[29:0],
              rp.pixel[index],
              nearest,
              best
              ));
      if (best > 3 && details_printed < 6) begin
        details_printed++;
        for (int n = 0; n < LAYER_LIMIT; n++) begin
          tb_lane_expect_t w;
          w = rp.lane[index*LAYER_LIMIT+n];
          if (!w.listed) continue;
          $display("DETAIL   layer %0d: inside %0d edge %0d maybe %0d lod %0.4f level %0d", n,
                   w.in_rect, w.near_edge, w.maybe, w.lambda, w.level);
          for (int k = 0; k < w.values; k++) begin
            $display("DETAIL     accepted rgba %0.4f %0.4f %0.4f %0.4f", w.rgba[k][0],
                     w.rgba[k][1], w.rgba[k][2], w.rgba[k][3]);
          end
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Lane probe checks
    // -------------------------------------------------------------------------
    function void lane_sample(input int eye, input int lane, input int row, input int col,
                              input slv_sample_t sample);
      int              frame;
      slv_tb_rowpair   rp;
      tb_lane_expect_t wanted;
      int              layer;
      int              index;
      longint unsigned line;
      longint unsigned first;
      tb_layer_t       desc;
      int x, y, fx, fy;
      real error_x, error_y;
      if (core_in_reset || !compare_samples) return;
      frame = (display_line <= row && display_line < timing.height) ? display_frame
          : display_frame + 1;
      if (mode_of(frame) != MODE_PRODUCED) begin
        samples_unplaced++;
        return;
      end
      rp = get_rowpair(eye, frame, row & ~1);
      if (rp == null) begin
        samples_unplaced++;
        return;
      end
      if (!sample.hit) return;
      index = (row % 2) * rp.width + col;

      // Find the layer by its texture
      layer = -1;
      line  = longint'(sample.line);
      for (int n = 0; n < LAYER_LIMIT; n++) begin
        desc  = frame_cfg[frame].layer[n];
        first = desc.tex_base / 128;
        if (rp.lane[index*LAYER_LIMIT+n].listed && line >= first && line < first + texture_lines(
                desc.w0, desc.h0, desc.levels
            ))
          layer = n;
      end
      if (layer < 0) begin
        error($sformatf(
              "eye %0d lane %0d pixel (%0d, %0d) frame %0d: hit on line 0x%0h, which no kept layer holds",
              eye,
              lane,
              col,
              row,
              frame,
              line
              ));
        return;
      end
      desc   = frame_cfg[frame].layer[layer];
      wanted = rp.lane[index*LAYER_LIMIT+layer];
      samples_checked++;
      if (int'(sample.level) == 0 && wanted.lambda < 0.0) mark("level clamped at 0");
      if (int'(sample.level) == desc.levels - 1 && wanted.lambda > desc.levels - 1)
        mark("level clamped at the last level");
      if (int'(sample.x) == level_width(
              desc.w0, int'(sample.level)
          ) - 1 || int'(sample.y) == level_width(
              desc.h0, int'(sample.level)
          ) - 1)
        mark("texel clamped at the far edge");
      sample_kinds[desc.format][desc.straight_alpha][desc.use_alpha]++;
      if (!wanted.in_rect && !wanted.near_edge) begin
        error($sformatf(
              "eye %0d lane %0d pixel (%0d, %0d) layer %0d: hit, expected a miss (u %f, v %f)",
              eye,
              lane,
              col,
              row,
              layer,
              wanted.u,
              wanted.v
              ));
        return;
      end

      // Level
      if (int'(sample.level) != wanted.level) begin
        if (int'(sample.level) != model.other_level(desc, wanted.lambda)) begin
          level_mismatches++;
          error($sformatf(
                "eye %0d lane %0d pixel (%0d, %0d) layer %0d: level %0d, expected %0d (lod %f)",
                eye,
                lane,
                col,
                row,
                layer,
                sample.level,
                wanted.level,
                wanted.lambda
                ));
          return;
        end
      end

      // Texel position at the level the lane chose
      model.footprint(desc, int'(sample.level), wanted.u, wanted.v, x, y, fx, fy);
      error_x = fabs((real'(sample.x) + sample.frac_x / SAMPLE_ONE) - (x + fx / TEXEL_ONE));
      error_y = fabs((real'(sample.y) + sample.frac_y / SAMPLE_ONE) - (y + fy / TEXEL_ONE));
      if (wanted.near_edge) return;
      if (error_x > largest_texel_error) largest_texel_error = error_x;
      if (error_y > largest_texel_error) largest_texel_error = error_y;
      if (error_x > 1.0 / 64.0 || error_y > 1.0 / 64.0)
        error($sformatf(
              "eye %0d lane %0d pixel (%0d, %0d) layer %0d level %0d: texel (%0d + %0d/%0d, %0d + %0d/%0d), expected (%0d + %0d/%0d, %0d + %0d/%0d)",
              eye,
              lane,
              col,
              row,
              layer,
              sample.level,
              sample.x,
              sample.frac_x,
              int'(SAMPLE_ONE),
              sample.y,
              sample.frac_y,
              int'(SAMPLE_ONE),
              x,
              fx,
              int'(TEXEL_ONE),
              y,
              fy,
              int'(TEXEL_ONE)
              ));
    endfunction

    // -------------------------------------------------------------------------
    // Summary
    // -------------------------------------------------------------------------
    function real fraction_within_one();
      return (pixels_checked == 0) ? 0.0 : real'(pixels_within_one) / real'(pixels_checked);
    endfunction

    function void report_pixels();
      $display(
          "FIGURE pixels checked %0d, within 1 LSB %0.4f%%, largest error %0d LSB, ambiguous %0d",
          pixels_checked, 100.0 * fraction_within_one(), largest_error, pixels_ambiguous);
      $display(
          "FIGURE lane samples checked %0d, unplaced %0d, largest texel error %0.5f, level mismatches %0d",
          samples_checked, samples_unplaced, largest_texel_error, level_mismatches);
      $display("FIGURE underflow cycles left %0d right %0d, background slots left %0d right %0d",
               underflow_cycles[0], underflow_cycles[1], background_slots[0], background_slots[1]);
    endfunction

    // Accuracy targets of the pixel comparison
    function void check_accuracy(input longint minimum_pixels);
      if (pixels_checked < minimum_pixels)
        error($sformatf(
              "only %0d pixels were compared, expected at least %0d", pixels_checked, minimum_pixels
              ));
      if (pixels_checked > 0 && fraction_within_one() < 0.999)
        error($sformatf(
              "%0.4f%% of pixels within 1 LSB, target 99.9%%", 100.0 * fraction_within_one()));
      if (largest_error > 3) error($sformatf("largest error %0d LSB, target 3", largest_error));
      if (largest_texel_error > 1.0 / 64.0)
        error($sformatf("largest texel error %0.5f, target 1/64", largest_texel_error));
    endfunction
  endclass

  slv_tb_scoreboard sb;

endpackage
