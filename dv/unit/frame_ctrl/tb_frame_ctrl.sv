// =============================================================================
// tb_frame_ctrl.sv : frame control against display, take, setup and eye models
// =============================================================================

module tb_frame_ctrl;

  import slv_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 6000000;
  localparam int unsigned TAKE_CYCLES = 24;
  localparam int unsigned HISTORY = 4096;

  // Cycles from a boundary to the setup start that it causes
  localparam int unsigned START_DELAY = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  string       scenario = "reset";

  always #5 clk = !clk;

  // The watchdog restarts with each scenario
  int unsigned scenario_start = 0;
  string       watched_scenario = "reset";

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (scenario != watched_scenario) begin
      watched_scenario = scenario;
      scenario_start   = cycle;
    end
    if (cycle - scenario_start > WATCHDOG_CYCLES) begin
      $display("FAIL tb_frame_ctrl: watchdog in scenario %s", scenario);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors < 40) $display("ERROR %0d [%s]: %s", cycle, scenario, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration seen by the core
  // ---------------------------------------------------------------------------
  slv_global_cfg_t committed;
  slv_global_cfg_t active;
  logic            enable = 1'b0;

  function automatic slv_global_cfg_t timing(int unsigned height, int unsigned v_total,
                                             int unsigned lead_lines, int unsigned lead_cycles,
                                             int unsigned window);
    slv_global_cfg_t config_value;
    config_value             = '0;
    config_value.width       = COORD_W'(256);
    config_value.height      = COORD_W'(height);
    config_value.v_total     = COORD_W'(v_total);
    config_value.lead_lines  = 8'(lead_lines);
    config_value.lead_cycles = 16'(lead_cycles);
    config_value.pose_window = 16'(window);
    return config_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Display timing generator
  // ---------------------------------------------------------------------------
  // A line lasts line_length cycles, and one cycle more whenever the phase of
  // line_fraction thousandths a line passes a whole cycle. A line index in
  // line_adjust lengthens or shortens that line in every frame instead.
  localparam int unsigned FRACTION_ONE = 1000;

  int unsigned               line_length = 100;
  int unsigned               line_fraction = 0;
  int unsigned               line_phase = 0;
  int                        line_extra = 0;
  int                        line_adjust                [int];
  int unsigned               display_v_total = 280;
  int unsigned               display_next_v_total = 280;
  int unsigned               display_count = 0;
  int unsigned               display_line = 0;
  int unsigned               line_start_cycle           [HISTORY];
  logic                      disp_line_start;
  logic        [COORD_W-1:0] disp_line_index;

  always @(posedge clk) begin
    if (int'(display_count) + 1 >= int'(line_length) + line_extra) begin
      int unsigned following;
      following = (display_line + 1 >= display_v_total) ? 0 : display_line + 1;
      display_count <= 0;
      if (line_adjust.exists(following)) begin
        line_extra <= line_adjust[following];
      end else if (line_phase + line_fraction >= FRACTION_ONE) begin
        line_phase <= line_phase + line_fraction - FRACTION_ONE;
        line_extra <= 1;
      end else begin
        line_phase <= line_phase + line_fraction;
        line_extra <= 0;
      end
      if (display_line + 1 >= display_v_total) begin
        display_line    <= 0;
        display_v_total <= display_next_v_total;
      end else begin
        display_line <= display_line + 1;
      end
    end else begin
      display_count <= display_count + 1;
    end
  end

  assign disp_line_start = (display_count == 0);
  assign disp_line_index = COORD_W'(display_line);

  always @(posedge clk) begin
    if (disp_line_start) line_start_cycle[display_line] = cycle;
  end

  task automatic wait_line(int unsigned line);
    do @(negedge clk); while (!(disp_line_start && (display_line == line)));
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                    take_req;
  logic                    take_done = 1'b0;
  logic                    take_valid = 1'b0;
  logic                    cdc_running;
  logic                    pose_valid = 1'b0;
  logic                    pose_ready;
  slv_pose_t               pose_data = '0;
  logic                    setup_frame_start;
  logic                    setup_frame_done = 1'b0;
  logic                    slice_start;
  logic      [SLICE_W-1:0] slice_index;
  logic                    slice_bank;
  slv_pose_t               slice_pose;
  logic                    setup_slice_done = 1'b0;
  logic                    grid_frame_start;
  logic                    eye_running;
  logic                    eye_frame_start;
  logic                    eye_parity;
  logic                    eye_abandon;
  logic      [   EYES-1:0] eye_slice_done = '0;
  logic      [   EYES-1:0] eye_frame_done = '0;
  logic                    event_frame;
  logic                    event_late_pose;
  logic                    event_late_slice;
  logic                    event_timing_error;

  slv_frame_ctrl u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cdc_frame_enable        (enable),
      .frame_cdc_take_req      (take_req),
      .cdc_frame_take_done     (take_done),
      .cdc_frame_take_valid    (take_valid),
      .frame_cdc_running       (cdc_running),
      .cdc_frame_global        (active),
      .disp_line_start         (disp_line_start),
      .disp_line_index         (disp_line_index),
      .pose_valid              (pose_valid),
      .pose_ready              (pose_ready),
      .pose_data               (pose_data),
      .frame_setup_frame_start (setup_frame_start),
      .setup_frame_frame_done  (setup_frame_done),
      .frame_setup_slice_start (slice_start),
      .frame_setup_slice_index (slice_index),
      .frame_setup_slice_bank  (slice_bank),
      .frame_setup_slice_pose  (slice_pose),
      .setup_frame_slice_done  (setup_slice_done),
      .frame_grid_frame_start  (grid_frame_start),
      .frame_eye_running       (eye_running),
      .frame_eye_frame_start   (eye_frame_start),
      .frame_eye_frame_parity  (eye_parity),
      .frame_eye_abandon       (eye_abandon),
      .eye_frame_slice_done    (eye_slice_done),
      .eye_frame_frame_done    (eye_frame_done),
      .frame_event_frame       (event_frame),
      .frame_event_late_pose   (event_late_pose),
      .frame_event_late_slice  (event_late_slice),
      .frame_event_timing_error(event_timing_error)
  );

  // ---------------------------------------------------------------------------
  // Take model: a fixed delay, the active copy replaced with the done pulse
  // ---------------------------------------------------------------------------
  int unsigned take_count = 0;
  int unsigned take_cycles = TAKE_CYCLES;
  int unsigned take_busy = 0;
  int unsigned take_request_cycle = 0;
  int          take_done_cycle = 0;
  bit          discard_next = 1'b0;

  always @(posedge clk) begin
    if (take_done) take_done_cycle = int'(cycle);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_busy  <= 0;
      take_done  <= 1'b0;
      take_valid <= 1'b0;
      active     <= '0;
    end else begin
      take_done  <= 1'b0;
      take_valid <= 1'b0;
      if (take_done && take_req) fail("take request still high in the done cycle");
      if (take_busy == 0) begin
        if (take_req && !take_done) begin
          take_busy          <= take_cycles;
          take_request_cycle <= cycle;
        end
      end else if (take_busy == 1) begin
        take_busy  <= 0;
        take_done  <= 1'b1;
        take_valid <= !discard_next;
        if (!discard_next) begin
          active     <= committed;
          take_count <= take_count + 1;
        end
        discard_next <= 1'b0;
      end else begin
        take_busy <= take_busy - 1;
        if (!take_req) fail("take request dropped before done");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Setup model: fixed program lengths, one program at a time
  // ---------------------------------------------------------------------------
  int unsigned setup_frame_cycles = 800;
  int unsigned setup_slice_cycles = 300;
  int unsigned setup_busy = 0;
  bit          setup_busy_slice = 1'b0;
  int unsigned setup_current = 0;
  int unsigned work_done_cycle = 0;
  int unsigned frame_start_cycle = 0;
  bit          setup_ready_slice        [64];

  // Slice starts seen, in order
  int unsigned start_cycle              [ $];
  int unsigned start_boundary           [ $];
  int unsigned start_index              [ $];
  slv_pose_t   start_pose               [ $];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_busy       <= 0;
      setup_frame_done <= 1'b0;
      setup_slice_done <= 1'b0;
    end else begin
      setup_frame_done <= 1'b0;
      setup_slice_done <= 1'b0;
      if ((setup_frame_start || slice_start) && (setup_busy != 0)) fail("setup started while busy");
      if (setup_frame_start && slice_start) fail("frame and slice setup together");
      if (setup_frame_start) begin
        setup_busy       <= setup_frame_cycles;
        setup_busy_slice <= 1'b0;
        frame_start_cycle = cycle;
      end else if (slice_start) begin
        setup_busy       <= setup_slice_cycles;
        setup_busy_slice <= 1'b1;
        setup_current    <= slice_index;
        if (slice_bank !== slice_index[0]) fail("slice bank is not the index parity");
        start_cycle.push_back(cycle);
        start_boundary.push_back(line_start_cycle[boundary_line(slice_index, active, display_v_total
                                 )] + active.lead_cycles);
        start_index.push_back(slice_index);
        start_pose.push_back(slice_pose);
      end else if (setup_busy == 1) begin
        setup_busy <= 0;
        if (setup_busy_slice) begin
          setup_slice_done <= 1'b1;
          setup_ready_slice[setup_current] = 1'b1;
        end else begin
          setup_frame_done <= 1'b1;
          work_done_cycle = cycle;
        end
      end else if (setup_busy > 1) begin
        setup_busy <= setup_busy - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Eye models: slices in order after their setup, frame done after the last
  // ---------------------------------------------------------------------------
  int unsigned eye_slice_cycles = 200;
  int          eye_stall_slice = -1;
  int unsigned eye_stall_cycles = 0;
  int unsigned abandon_count = 0;
  int unsigned abandon_cycle = 0;

  for (genvar eye = 0; eye < EYES; eye++) begin : g_eye
    int unsigned done_count;
    int unsigned busy;
    bit          frame_over;
    bit          producing;
    int unsigned slices;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_count = 0;
        busy       = 0;
        frame_over = 1'b1;
        producing  = 1'b0;
        eye_slice_done[eye] <= 1'b0;
        eye_frame_done[eye] <= 1'b0;
      end else begin
        eye_slice_done[eye] <= 1'b0;
        eye_frame_done[eye] <= 1'b0;
        if (eye_frame_start) begin
          done_count = 0;
          busy       = 0;
          frame_over = 1'b0;
          producing  = 1'b0;
          slices     = active.height / SLICE_ROWS;
          if (eye == 0) for (int k = 0; k < 64; k++) setup_ready_slice[k] = 1'b0;
        end else if (eye_abandon && !frame_over) begin
          frame_over = 1'b1;
          eye_frame_done[eye] <= 1'b1;
        end else if (!frame_over) begin
          if (!producing && setup_ready_slice[done_count]) begin
            producing = 1'b1;
            busy = eye_slice_cycles + eye;
            if (int'(done_count) == eye_stall_slice) busy = busy + eye_stall_cycles;
          end else if (producing) begin
            if (busy > 1) begin
              busy = busy - 1;
            end else begin
              producing = 1'b0;
              eye_slice_done[eye] <= 1'b1;
              done_count++;
              if (done_count == slices) begin
                frame_over = 1'b1;
                eye_frame_done[eye] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pose port driver and monitors
  // ---------------------------------------------------------------------------
  int unsigned handshake_cycle          [$];
  slv_pose_t   handshake_pose           [$];
  int unsigned window_rise = 0;
  int unsigned window_fall = 0;
  logic        pose_ready_q = 1'b0;
  int unsigned late_pose_count = 0;
  int unsigned late_slice_count = 0;
  int unsigned timing_error_count = 0;
  int unsigned frame_event_count = 0;
  int unsigned eye_start_count = 0;
  int unsigned window_rises = 0;
  logic        eye_frame_start_q = 1'b0;
  int unsigned start_error_count = 0;

  always @(posedge clk) begin
    pose_ready_q <= pose_ready;
    if (pose_ready && !pose_ready_q) begin
      window_rise = cycle;
      window_rises++;
    end
    if (!pose_ready && pose_ready_q) window_fall = cycle;
    if (pose_valid && pose_ready) begin
      handshake_cycle.push_back(cycle);
      handshake_pose.push_back(pose_data);
    end
    if (event_late_pose) late_pose_count++;
    if (event_late_slice) late_slice_count++;
    if (event_timing_error) begin
      timing_error_count++;
      if (eye_frame_start_q) start_error_count++;
    end
    eye_frame_start_q <= eye_frame_start;
    if (event_frame) frame_event_count++;
    if (eye_frame_start) eye_start_count++;
    if (eye_abandon) begin
      abandon_count++;
      abandon_cycle = cycle;
    end
    if (rst_n && $isunknown({pose_ready, take_req, slice_start, setup_frame_start, eye_running}))
      fail("control output unknown");
  end

  function automatic slv_pose_t make_pose(int unsigned tag);
    slv_pose_t pose;
    pose = '0;
    pose.orientation.w = FP32_ONE;
    pose.position.x = 32'(tag);
    return pose;
  endfunction

  // Offer one pose from a given cycle until it is taken
  task automatic offer_pose(int unsigned at_cycle, int unsigned tag);
    while (cycle < at_cycle) @(negedge clk);
    pose_valid = 1'b1;
    pose_data  = make_pose(tag);
    do @(posedge clk); while (!pose_ready);
    @(negedge clk);
    pose_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Expected boundaries
  // ---------------------------------------------------------------------------
  function automatic int unsigned boundary_line(int unsigned slice, slv_global_cfg_t config_value,
                                                int unsigned v_total);
    int line;
    line = int'(slice * SLICE_ROWS) - int'(config_value.lead_lines);
    if (line < 0) line = line + int'(v_total);
    return line;
  endfunction

  // Checks every slice start after a given point against its boundary
  task automatic check_starts(int unsigned first, int unsigned v_total, bit check_windows);
    for (int unsigned n = first; n < start_cycle.size(); n++) begin
      if (start_cycle[n] != start_boundary[n] + START_DELAY) begin
        fail($sformatf(
             "slice %0d started at %0d, boundary at %0d",
             start_index[n],
             start_cycle[n],
             start_boundary[n]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pose window placement model
  // ---------------------------------------------------------------------------
  // Placement of section 8.3 of the specification from the line starts as
  // driven. N_S follows the shortest measured line, restarted by a line more
  // than one cycle longer. A window that begins in line n was placed with N_S
  // as it stood after the start of line n - 2.
  localparam int unsigned STROBE_HISTORY = 64;
  localparam int unsigned BACK_LINES_MAX = 31;

  int unsigned strobe_count = 0;
  int unsigned strobe_cycle              [STROBE_HISTORY];
  int unsigned strobe_short              [STROBE_HISTORY];
  bit          model_line_seen = 1'b0;
  bit          model_short_valid = 1'b0;
  int unsigned model_short = 0;
  int unsigned model_last_start = 0;

  bit          placement_check = 1'b0;
  bit          pose_stream = 1'b0;
  int          ready_first = -1;
  int          ready_last = -1;
  bit          window_due = 1'b0;
  bit          window_due_checked = 1'b0;
  bit          window_boundary;
  int unsigned window_due_boundary = 0;
  int unsigned window_due_first = 0;
  int unsigned window_due_back = 0;
  bit          window_due_bounded = 1'b0;
  int unsigned windows_unbounded = 0;
  int unsigned windows_checked = 0;

  // Lines back and offset of a window from its boundary's own line start
  function automatic void window_place(int unsigned window, int unsigned lead,
                                       int unsigned line_short, output int unsigned back,
                                       output int unsigned offset);
    if (window <= lead) begin
      back   = 0;
      offset = lead - window;
    end else begin
      back   = (window - lead + line_short - 1) / line_short;
      offset = back * line_short - (window - lead);
    end
  endfunction

  // First cycle of the window before the boundary of line n_b. Its window
  // opens in the first line at most its lines back from the boundary, at the
  // offset where that is exact and on the strobe where the line is overdue.
  // The bound applies where each line from there lasts N_S or N_S + 1 cycles.
  function automatic bit expected_first(int unsigned n_b, output int unsigned first,
                                        output int unsigned back, output bit bounded);
    int unsigned lines_back;
    int unsigned offset;
    int unsigned line_short;
    int unsigned length;
    for (int lines = BACK_LINES_MAX; lines >= 0; lines--) begin
      if (n_b < lines + 2) continue;
      line_short = strobe_short[(n_b-lines-2)%STROBE_HISTORY];
      window_place(active.pose_window, active.lead_cycles, line_short, lines_back, offset);
      if (lines_back >= lines) begin
        first   = strobe_cycle[(n_b-lines)%STROBE_HISTORY] + ((lines_back == lines) ? offset : 0);
        back    = lines;
        bounded = (lines_back == lines);
        for (int line = lines; line > 0; line--) begin
          length = strobe_cycle[(n_b-line+1)%STROBE_HISTORY] - strobe_cycle[(n_b-line)%STROBE_HISTORY];
          if (length != line_short && length != line_short + 1) bounded = 1'b0;
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_line_seen   = 1'b0;
      model_short_valid = 1'b0;
    end else if (disp_line_start) begin
      if (model_line_seen) begin
        if (!model_short_valid || (cycle - model_last_start < model_short) ||
            (cycle - model_last_start > model_short + 1)) begin
          model_short = cycle - model_last_start;
        end
        model_short_valid = 1'b1;
      end
      model_line_seen  = 1'b1;
      model_last_start = cycle;
    end
    if (disp_line_start) begin
      strobe_count++;
      strobe_cycle[strobe_count%STROBE_HISTORY] = cycle;
      strobe_short[strobe_count%STROBE_HISTORY] = model_short;
    end

    // Ready cycles since the last boundary
    if (pose_ready) begin
      if (ready_first < 0) ready_first = cycle;
      ready_last = cycle;
    end

    // A boundary line of section 8.1 schedules the check of its window
    if (disp_line_start && rst_n) begin
      int unsigned row;
      row = (display_line + active.lead_lines) % display_v_total;
      if ((row % SLICE_ROWS == 0) && (row < active.height)) begin
        window_due = 1'b1;
        window_due_checked = placement_check;
        window_due_boundary = cycle + active.lead_cycles;
        if (!expected_first(
                strobe_count, window_due_first, window_due_back, window_due_bounded
            )) begin
          if (placement_check) fail($sformatf("no placement of the window for row %0d", row));
          window_due_checked = 1'b0;
        end
      end
    end

    // A window may close only at its boundary
    window_boundary = window_due && (cycle == window_due_boundary);
    if (placement_check && !pose_ready && (ready_first >= 0) && !window_boundary)
      fail($sformatf("window closed at %0d without a boundary", cycle));

    if (window_boundary && window_due_checked) begin
      int unsigned boundary;
      int unsigned window;
      boundary = window_due_boundary;
      window   = active.pose_window;
      windows_checked++;
      if ((ready_last != int'(boundary) - 1) || (ready_first != int'(window_due_first))) begin
        fail($sformatf(
             "window %0d, lead %0d: ready from %0d to %0d, expected %0d to %0d, boundary %0d",
             window,
             active.lead_cycles,
             ready_first,
             ready_last,
             window_due_first,
             boundary - 1,
             boundary
             ));
      end

      // Bound of the specification for lines of N_S or N_S + 1 cycles
      if (!window_due_bounded) windows_unbounded++;
      if (window_due_bounded && ((window_due_first > boundary - window) ||
          (window_due_first + window_due_back < boundary - window))) begin
        fail($sformatf(
             "window %0d, lead %0d: first cycle %0d outside %0d to %0d",
             window,
             active.lead_cycles,
             window_due_first,
             boundary - window - window_due_back,
             boundary - window
             ));
      end
    end
    if (window_boundary) window_due = 1'b0;
    if (!pose_ready) begin
      ready_first = -1;
      ready_last  = -1;
    end
  end

  // A pose offered in every cycle, tagged with the cycle
  always @(negedge clk) begin
    if (pose_stream) begin
      pose_valid = 1'b1;
      pose_data  = make_pose(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------
  task automatic core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    start_cycle.delete();
    start_boundary.delete();
    start_index.delete();
    start_pose.delete();
    handshake_cycle.delete();
    handshake_pose.delete();
    late_pose_count    = 0;
    late_slice_count   = 0;
    timing_error_count = 0;
    frame_event_count  = 0;
    eye_start_count    = 0;
    abandon_count      = 0;
    eye_stall_slice    = -1;
    rst_n              = 1'b1;
  endtask

  // Waits for the next slice start of a given index, or fails after a limit
  task automatic wait_slice(int unsigned index, int unsigned limit);
    int unsigned deadline;
    deadline = cycle + limit;
    do @(negedge clk); while (!(slice_start && (slice_index == index)) && (cycle < deadline));
    if (cycle >= deadline) fail($sformatf("no setup of slice %0d", index));
    @(negedge clk);
  endtask

  // Counts the cycles with the pose port ready up to the start of a line
  task automatic ready_cycles_until(int unsigned line, output int unsigned count);
    count = 0;
    do begin
      @(negedge clk);
      if (pose_ready) count++;
    end while (!(disp_line_start && (display_line == line)));
  endtask

  // Verifies that the slices of one frame start in order and exactly once
  task automatic check_order(int unsigned first, int unsigned count);
    if (start_index.size() < first + count) begin
      fail($sformatf("%0d slice starts, expected at least %0d", start_index.size() - first, count));
      return;
    end
    for (int unsigned n = 0; n < count; n++) begin
      if (start_index[first+n] != n) begin
        fail($sformatf("start %0d is slice %0d", n, start_index[first+n]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Take after reset, boundaries, pose window edges and late pose
  task automatic scenario_windows();
    int unsigned first;
    int unsigned boundary;
    int unsigned hold_tag;
    scenario             = "windows";
    line_length          = 100;
    display_next_v_total = 280;
    committed            = timing(256, 280, 2, 10, 150);
    enable               = 1'b1;
    core_reset();

    // Immediate take at once
    repeat (4) @(negedge clk);
    if (!take_req && (take_busy == 0) && (take_count == 0)) fail("no take after reset");

    // First produced frame: wait for its slice 0, then offer poses per slice
    wait_slice(0, 200000);
    first = start_cycle.size() - 1;
    if (!eye_running) fail("not running after slice 0");
    wait_slice(0, 200000);
    first = start_cycle.size() - 1;

    // Slice 1: one handshake in the window; slice 2: last cycle of the window
    boundary = line_start_cycle[boundary_line(0, active, 280)] + active.lead_cycles;
    boundary = boundary + 32 * line_length;
    offer_pose(boundary - 100, 11);
    wait_slice(1, 10000);
    if (start_pose[$] !== make_pose(11)) fail("slice 1 did not take its pose");
    if (window_fall != boundary)
      fail($sformatf("window closed at %0d, boundary %0d", window_fall, boundary));
    if (window_rise != boundary - 150)
      fail($sformatf("window opened at %0d, expected %0d", window_rise, boundary - 150));

    boundary = boundary + 32 * line_length;
    offer_pose(boundary - 1, 12);
    if (handshake_cycle[$] != boundary - 1) fail("handshake not in the last window cycle");
    wait_slice(2, 10000);
    if (start_pose[$] !== make_pose(12)) fail("slice 2 did not take a pose from the last cycle");

    // Slice 3: offered at the boundary, taken in slice 4's window
    boundary = boundary + 32 * line_length;
    hold_tag = late_pose_count;
    offer_pose(boundary, 13);
    if (handshake_cycle[$] != boundary + 32 * line_length - 150)
      fail("late offer not taken at the next window");
    if (start_pose[start_pose.size()-2] !== make_pose(12))
      fail("slice 3 did not hold the old pose");
    if (late_pose_count != hold_tag + 1) fail("late pose not counted for slice 3");
    wait_slice(4, 10000);
    if (start_pose[$] !== make_pose(13)) fail("slice 4 did not take the waiting pose");

    // Several handshakes: the newest wins
    boundary = boundary + 64 * line_length;
    offer_pose(boundary - 140, 14);
    offer_pose(boundary - 60, 15);
    wait_slice(5, 10000);
    if (start_pose[$] !== make_pose(15)) fail("slice 5 did not take the newest pose");

    wait_slice(0, 100000);
    check_starts(first, 280, 1'b1);
    check_order(first, 8);
    if (late_slice_count != 0) fail("late slice without a busy bank");
    if (timing_error_count != 0) fail("timing error with enough blanking");
    if (eye_start_count != frame_event_count) fail("frame starts and frame events differ");
    $display("tb_frame_ctrl: windows checked, %0d frames, %0d late poses", frame_event_count,
             late_pose_count);
  endtask

  // V_TOTAL switch from 1950 to 280 lines and back (design review R12)
  task automatic scenario_v_total();
    int unsigned first;
    scenario             = "v_total";
    line_length          = 40;
    setup_frame_cycles   = 600;
    setup_slice_cycles   = 300;
    eye_slice_cycles     = 200;
    display_next_v_total = 1950;
    committed            = timing(1920, 1950, 2, 10, 150);
    wait_line(0);
    core_reset();
    wait_slice(0, 400000);
    first = start_cycle.size() - 1;
    wait_slice(59, 400000);
    check_order(first, 60);
    check_starts(first, 1950, 1'b0);

    // Commit the small timing; the display follows at its next line 0
    committed = timing(256, 280, 2, 10, 150);
    display_next_v_total = 280;
    wait_line(0);
    wait_slice(0, 400000);
    first = start_cycle.size() - 1;
    if (display_v_total != 280) fail("display did not switch");
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 280, 1'b0);

    // And back to 1950
    committed = timing(1920, 1950, 2, 10, 150);
    display_next_v_total = 1950;
    wait_line(0);
    wait_slice(0, 400000);
    first = start_cycle.size() - 1;
    wait_slice(59, 400000);
    check_order(first, 60);
    check_starts(first, 1950, 1'b0);
    if (timing_error_count != 0) fail("timing error across the switch");
    $display("tb_frame_ctrl: V_TOTAL switched 1950, 280, 1950 with %0d frames", frame_event_count);
  endtask

  // Busy bank: slice 1 held in the eyes past boundaries 3 and 4 (design review R13)
  task automatic scenario_busy_bank();
    int unsigned first;
    int unsigned boundary;
    scenario             = "busy_bank";
    line_length          = 100;
    setup_frame_cycles   = 800;
    display_next_v_total = 280;
    committed            = timing(256, 280, 2, 10, 150);
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(0, 200000);
    first = start_cycle.size() - 1;
    boundary = start_boundary[first];
    eye_stall_slice = 1;
    eye_stall_cycles = 3 * 32 * line_length + 500;

    // Poses for slices 3 and 4, whose setups both wait for their banks
    offer_pose(boundary + 3 * 32 * line_length - 50, 31);
    offer_pose(boundary + 4 * 32 * line_length - 50, 32);
    wait_slice(7, 100000);
    eye_stall_slice = -1;
    check_order(first, 8);
    if (late_slice_count != 2) fail($sformatf("%0d late slices, expected 2", late_slice_count));
    for (int unsigned n = first + 3; n < first + 6; n++) begin
      if (start_cycle[n] <= start_cycle[n-1]) fail("waiting setups out of order");
    end
    if (start_cycle[first+3] < boundary + 4 * 32 * line_length) fail("slice 3 did not wait");
    if (start_pose[first+3] !== make_pose(32)) fail("waiting slice 3 did not take the newest pose");
    if (start_pose[first+4] !== make_pose(32)) fail("waiting slice 4 did not take the newest pose");
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    wait_slice(7, 100000);
    check_starts(first, 280, 1'b0);
    $display("tb_frame_ctrl: busy bank gave %0d late slices and recovered", late_slice_count);
  endtask

  // Blanking at the minimum and one line below (design review R9)
  task automatic scenario_timing_error();
    int unsigned first;
    int unsigned work;
    int unsigned minimum;
    scenario             = "timing_error";
    line_length          = 100;
    setup_frame_cycles   = 1500;
    display_next_v_total = 280;
    committed            = timing(256, 280, 2, 10, 150);
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_line(256);
    wait_slice(0, 200000);
    work = work_done_cycle - line_start_cycle[256];

    // Smallest blanking with (V_TOTAL - LEAD_LINES - H) N_L + LEAD_CYCLES >= work
    minimum = 256 + 2 + (work - 10 + line_length - 1) / line_length;
    committed = timing(256, minimum, 2, 10, 150);
    display_next_v_total = minimum;
    wait_line(0);
    wait_slice(0, 200000);
    wait_slice(0, 200000);
    first = timing_error_count;
    if (timing_error_count != 0) fail("timing error at the minimum blanking");

    committed = timing(256, minimum - 1, 2, 10, 150);
    display_next_v_total = minimum - 1;
    wait_line(0);
    wait_slice(0, 200000);
    wait_slice(0, 200000);
    if (timing_error_count == 0) fail("no timing error one line below the minimum");
    if (start_cycle[$] != work_done_cycle + START_DELAY)
      fail("slice 0 did not start when the work was done");
    first = start_cycle.size() - 1;
    wait_slice(7, 100000);
    check_order(first, 8);
    $display("tb_frame_ctrl: take work %0d cycles, minimum V_TOTAL %0d, %0d timing errors below",
             work, minimum, timing_error_count);
  endtask

  // ENABLE rising while stopped: immediate take, V_TOTAL applied at once
  task automatic scenario_enable_rise();
    int unsigned first;
    scenario             = "enable_rise";
    line_length          = 100;
    setup_frame_cycles   = 800;
    display_next_v_total = 300;
    committed            = timing(256, 280, 2, 10, 150);
    enable               = 1'b0;
    core_reset();
    wait_line(0);
    wait_line(0);
    if (take_count != 0 && take_busy != 0) fail("take while ENABLE is low");
    committed = timing(256, 300, 2, 10, 150);
    wait_line(100);
    enable = 1'b1;
    repeat (4) @(negedge clk);
    if (!take_req) fail("no immediate take after ENABLE rose");
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (display_line != 300 - 2)
      fail($sformatf("slice 0 at line %0d, expected %0d", display_line, 298));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    $display("tb_frame_ctrl: ENABLE rise took at once");
  endtask

  // Abandon one line after the take point
  task automatic scenario_abandon();
    int unsigned frames;
    scenario             = "abandon";
    line_length          = 100;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(0, 200000);
    eye_stall_slice  = 7;
    eye_stall_cycles = 1000000;
    wait_line(257);
    repeat (2) @(negedge clk);
    if (abandon_count != 1) fail("no abandon one line after the take point");
    if (abandon_cycle != line_start_cycle[257] + 1) fail("abandon not at the line start");
    eye_stall_slice = -1;
    frames = frame_event_count;
    wait_slice(0, 100000);
    wait_slice(7, 100000);
    if (frame_event_count != frames + 1) fail("no take after the abandon");
    $display("tb_frame_ctrl: abandon at line H + 1");
  endtask

  // ENABLE falling mid-frame (design review R14)
  task automatic scenario_enable_fall();
    int unsigned first;
    int unsigned takes;
    scenario = "enable_fall";
    line_length = 100;
    enable = 1'b1;
    wait_slice(0, 200000);
    first = start_cycle.size() - 1;
    wait_slice(3, 100000);
    enable = 1'b0;
    takes  = take_count;
    wait_slice(7, 100000);
    check_order(first, 8);
    wait_line(0);
    if (eye_running) fail("still running after the frame");
    wait_line(0);
    if (take_count != takes) fail("take after ENABLE fell");
    if (start_cycle.size() != first + 8) fail("setup after ENABLE fell");
    if (pose_ready) fail("pose window open while stopped");
    $display("tb_frame_ctrl: ENABLE fall finished the frame and stopped");
  endtask

  // Core reset mid-frame resumes at a later frame (design review R11)
  task automatic scenario_reset_mid_frame();
    int unsigned first;
    scenario = "reset_mid_frame";
    enable   = 1'b1;
    wait_line(0);
    wait_slice(0, 200000);
    wait_slice(3, 100000);
    core_reset();
    wait_slice(0, 200000);
    first = start_cycle.size() - 1;
    if (start_index[0] != 0) fail("first setup after reset is not slice 0");
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    $display("tb_frame_ctrl: reset mid-frame resumed at slice 0");
  endtask

  // ENABLE rising too close to slice 0: that frame is skipped, the next produced
  task automatic scenario_enable_skip();
    int unsigned first;
    int unsigned frames;
    int unsigned ready;
    scenario             = "enable_skip";
    line_length          = 100;
    setup_frame_cycles   = 800;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b0;
    wait_line(0);
    core_reset();
    wait_line(300 - 2 - 5);
    enable = 1'b1;
    wait_line(0);
    if (start_cycle.size() != 0) fail("slice set up for a frame whose take work was late");
    if (eye_running) fail("running during a skipped frame");
    if (timing_error_count != 0) fail("timing error for a skipped frame");
    ready_cycles_until(250, ready);
    if (ready != 0) fail($sformatf("pose port ready for %0d cycles in a skipped frame", ready));
    frames = frame_event_count;
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (frame_event_count != frames + 1) fail("no take at the skipped frame's take point");
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    $display("tb_frame_ctrl: late immediate take skipped one frame");
  endtask

  // ENABLE rising just after slice 0's boundary after a core reset, before
  // frame control knows V_TOTAL: the frame that follows is skipped and opens
  // no window, while poses are offered in every cycle
  task automatic scenario_stopped_windows();
    int unsigned first;
    int unsigned late;
    int unsigned ready;
    int unsigned takes;
    int unsigned frames;
    scenario             = "stopped_windows";
    line_length          = 100;
    setup_frame_cycles   = 800;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b0;
    wait_line(0);
    core_reset();
    wait_line(300 - 2 + 1);
    pose_stream = 1'b1;
    takes       = take_count;
    frames      = frame_event_count;
    enable      = 1'b1;
    late        = late_pose_count;

    // Slices 1 to 7 of the frame that is not produced
    wait_line(0);
    ready_cycles_until(256, ready);
    if (ready != 0)
      fail($sformatf("pose port ready for %0d cycles in a frame not produced", ready));
    if (eye_running) fail("running in a frame not produced");
    if (late_pose_count != late) fail("late pose counted in a frame not produced");

    // The skipped frame takes again at line H, and the next frame takes the
    // newest pose at every boundary
    wait_line(257);
    if (take_count != takes + 2) fail("no take at the skipped frame's take point");
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (frame_event_count != frames + 2)
      fail($sformatf(
           "%0d frame events up to the produced frame, expected 2", frame_event_count - frames));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    for (int unsigned n = first; n < first + 8; n++) begin
      if (start_pose[n] !== make_pose(start_boundary[n] - 1)) begin
        fail($sformatf(
             "slice %0d did not take the pose of cycle %0d", start_index[n], start_boundary[n] - 1
             ));
      end
    end
    if (late_pose_count != late) fail("late pose in the produced frame");
    pose_stream = 1'b0;
    pose_valid  = 1'b0;
    $display("tb_frame_ctrl: no window in a frame not produced, poses taken from the next");
  endtask

  // Immediate take with the engine stopped, ENABLE raised a number of cycles
  // before slice 0's boundary. The frame that begins at the next line 0 is
  // produced if the take's work is done before the first cycle of its slice 0
  // window, or before the boundary where POSE_WINDOW is 0, and otherwise the
  // frame after it. Lines of exactly 100 cycles put that window at the boundary
  // minus POSE_WINDOW.
  task automatic immediate_take_case(string name, int unsigned window, int unsigned enable_lead,
                                     int unsigned take_length, int unsigned setup_length,
                                     bit expect_produced);
    int unsigned boundary;
    int unsigned window_first;
    int unsigned enable_cycle;
    int unsigned late;
    int unsigned errors_before;
    int unsigned starts;
    int unsigned ready;
    int unsigned first;
    int unsigned take_boundary;
    int unsigned work_cycle;
    bit          produced;
    scenario             = name;
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, window);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);

    // Stop after this frame, then stay stopped for a whole frame
    enable = 1'b0;
    wait_line(0);
    wait_line(0);
    if (eye_running) fail("engine not stopped");
    take_cycles        = take_length;
    setup_frame_cycles = setup_length;
    pose_stream        = 1'b1;
    wait_line(200);
    @(negedge clk);
    boundary      = line_start_cycle[200] + (300 - 2 - 200) * line_length + active.lead_cycles;
    window_first  = boundary - window;
    late          = late_pose_count;
    errors_before = timing_error_count;
    starts        = start_cycle.size();
    while (cycle + enable_lead < boundary) @(negedge clk);
    enable_cycle = cycle;
    enable       = 1'b1;

    // Expected fate from the work as the setup model finished it
    ready        = 0;
    while (cycle < boundary + START_DELAY + 1) begin
      @(negedge clk);
      if (pose_ready) ready++;
    end
    take_boundary = boundary;
    work_cycle    = work_done_cycle;
    produced      = (work_cycle > enable_cycle) && (work_cycle + 1 < window_first);
    if (produced != expect_produced)
      fail($sformatf(
           "take from %0d done at %0d against the window at %0d, not the case intended",
           enable_cycle,
           work_cycle,
           window_first
           ));

    if (produced) begin
      if (ready != window)
        fail($sformatf("window open for %0d cycles, expected %0d", ready, window));
      if ((window != 0) && (window_rise != window_first))
        fail($sformatf("window opened at %0d, expected %0d", window_rise, window_first));
      if ((window != 0) && (window_fall != boundary))
        fail($sformatf("window closed at %0d, boundary %0d", window_fall, boundary));
      if (start_cycle.size() != starts + 1) fail("slice 0 not set up at its boundary");
      if (!eye_running) fail("frame after the take not produced");
      first = starts;
    end else begin
      if (ready != 0)
        fail($sformatf("pose port ready for %0d cycles before a skipped frame", ready));
      if (start_cycle.size() != starts) fail("slice set up in a skipped frame");
      if (eye_running) fail("running in a skipped frame");

      // The frame after it is produced at the next boundary
      boundary = boundary + 300 * line_length;
      wait_slice(0, 100000);
      first = start_cycle.size() - 1;
    end
    if ((start_index[first] != 0) || (start_boundary[first] != boundary))
      fail($sformatf(
           "slice %0d set up for boundary %0d, expected slice 0 at %0d",
           start_index[first],
           start_boundary[first],
           boundary
           ));
    if ((window != 0) && (start_pose[first] !== make_pose(boundary - 1)))
      fail($sformatf("slice 0 did not take the pose of cycle %0d", boundary - 1));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);

    // With no window every boundary of the produced frame is late
    if (late_pose_count != late + ((window == 0) ? 8 : 0))
      fail($sformatf("%0d late poses, expected %0d", late_pose_count - late, (window == 0) ? 8 : 0
           ));
    if (timing_error_count != errors_before) fail("timing error after an immediate take");
    pose_stream        = 1'b0;
    pose_valid         = 1'b0;
    take_cycles        = TAKE_CYCLES;
    setup_frame_cycles = 800;
    $display("tb_frame_ctrl: window %0d, take %0d cycles before slice 0's boundary, %s, %s",
             window, take_boundary - enable_cycle, (work_cycle > enable_cycle) ? $sformatf
             ("work done %0d cycles before it", int'(take_boundary) - int'(work_cycle) - 1)
             : "work still running then",
             produced ? "frame produced" : "frame skipped with no window");
  endtask

  // Work done before the window, inside it, and a take after it has begun,
  // then work done before and after the boundary with no window
  task automatic scenario_immediate_take();
    immediate_take_case("take_before_window", 150, 1200, TAKE_CYCLES, 800, 1'b1);
    immediate_take_case("take_work_in_window", 150, 900, TAKE_CYCLES, 800, 1'b0);
    immediate_take_case("take_in_window", 150, 100, 4, 20, 1'b0);
    immediate_take_case("take_no_window", 0, 900, TAKE_CYCLES, 800, 1'b1);
    immediate_take_case("take_late_no_window", 0, 50, TAKE_CYCLES, 800, 1'b0);
  endtask

  // A discarded take starts no frame. The engine stops at slice 0's boundary
  // and, with ENABLE still high, takes again at once. The frame of that
  // boundary is skipped, and the take at its take point arms the next one.
  task automatic scenario_discard();
    int unsigned starts;
    int unsigned takes;
    int unsigned boundary;
    int unsigned delay;
    scenario = "discard";
    enable   = 1'b1;
    wait_slice(0, 200000);
    wait_slice(4, 100000);
    discard_next = 1'b1;
    starts = eye_start_count;
    takes = take_count;
    wait_line(0);
    wait_line(100);
    boundary = line_start_cycle[boundary_line(0, active, display_v_total)] + active.lead_cycles;
    if (eye_start_count != starts + 1) fail("frame started from a discarded take");
    if (eye_running) fail("running in the frame of the boundary that stopped the engine");
    if (take_count != takes + 1)
      fail($sformatf("%0d takes after the stop, expected 1", take_count - takes));
    if ((take_request_cycle <= boundary) || (take_request_cycle > boundary + 10))
      fail($sformatf(
           "take asked for at %0d, expected just after the boundary at %0d",
           take_request_cycle,
           boundary
           ));
    delay = take_request_cycle - boundary;
    wait_slice(7, 200000);
    if (eye_start_count != starts + 2) fail("no frame produced after the immediate take");
    if (take_count != takes + 2) fail("no take at the skipped frame's take point");
    $display("tb_frame_ctrl: discarded take started no frame, take %0d cycles after the stop",
             delay);
  endtask

  // A take at the take point discarded inside slice 0's window closes the
  // window at once, and the frame is neither produced nor counted late
  task automatic scenario_discard_window();
    int unsigned starts;
    int unsigned late;
    int unsigned boundary;
    int unsigned early;
    scenario             = "discard_window";
    line_length          = 100;
    setup_frame_cycles   = 800;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(7, 100000);

    // The take starts at line 256 and ends about 90 cycles into the window
    take_cycles  = 41 * line_length + 50;
    discard_next = 1'b1;
    starts       = eye_start_count;
    late         = late_pose_count;
    wait_line(0);
    boundary = line_start_cycle[300-2] + active.lead_cycles;
    if (window_rise != boundary - 150)
      fail($sformatf("window opened at %0d, expected %0d", window_rise, boundary - 150));
    if ((window_fall <= window_rise) || (window_fall >= boundary))
      fail($sformatf(
           "window closed at %0d, expected before the boundary at %0d", window_fall, boundary));
    early = boundary - window_fall;
    if (late_pose_count != late) fail("late pose for a frame whose take was discarded");
    if (eye_start_count != starts) fail("frame started from a discarded take");
    if (eye_running) fail("running after a discarded take");


    // The engine stopped at the boundary and took again at once
    if ((take_busy == 0) || (take_request_cycle <= boundary) || (take_request_cycle > boundary + 10))
      fail($sformatf("no take just after the boundary at %0d", boundary));
    take_cycles = TAKE_CYCLES;
    wait_slice(7, 200000);
    if (eye_start_count != starts + 2) fail("no frame produced after the immediate take");
    $display("tb_frame_ctrl: take discarded in the window closed it %0d cycles before the boundary",
             early);
  endtask

  // Register defaults: LEAD_CYCLES 0 puts the boundary on the line start, and
  // the 500-cycle window reaches six lines back
  task automatic scenario_default_timing();
    int unsigned first;
    int unsigned boundary;
    scenario             = "default_timing";
    line_length          = 100;
    setup_frame_cycles   = 800;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 0, 500);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(0, 200000);
    first = start_cycle.size() - 1;
    boundary = line_start_cycle[300-2] + 32 * line_length;
    offer_pose(boundary - 500, 21);
    if (handshake_cycle[$] != boundary - 500) fail("pose not taken in the first window cycle");
    wait_slice(1, 10000);
    if (window_rise != boundary - 500)
      fail($sformatf("window opened at %0d, expected %0d", window_rise, boundary - 500));
    if (window_fall != boundary)
      fail($sformatf("window closed at %0d, boundary %0d", window_fall, boundary));
    if (start_pose[$] !== make_pose(21)) fail("slice 1 did not take its pose");
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    $display("tb_frame_ctrl: default timing registers checked");
  endtask

  // Frame of four slices for the placement checks
  localparam int unsigned PLACEMENT_HEIGHT = 128;
  localparam int unsigned PLACEMENT_V_TOTAL = 192;
  localparam int unsigned PLACEMENT_SLICES = PLACEMENT_HEIGHT / SLICE_ROWS;
  localparam int unsigned PLACEMENT_LINE = PLACEMENT_HEIGHT + 44;

  // One window and lead over a whole frame, with a pose offered in every cycle
  task automatic placement_frame(int unsigned window, int unsigned lead);
    int unsigned lead_lines;
    int unsigned checked;
    int unsigned first;
    int unsigned late;
    lead_lines      = lead / line_length + 2;
    placement_check = 1'b0;
    committed       = timing(PLACEMENT_HEIGHT, PLACEMENT_V_TOTAL, lead_lines, lead, window);

    // Taken at line H, and placed from the lines that follow
    wait_line(PLACEMENT_HEIGHT);
    wait_line(PLACEMENT_LINE);
    checked         = windows_checked;
    first           = start_cycle.size();
    late            = late_pose_count;
    placement_check = 1'b1;
    wait_line(PLACEMENT_LINE);
    placement_check = 1'b0;

    // A boundary up to 31 lines after its line start is checked after the frame
    while (window_due) @(negedge clk);
    repeat (START_DELAY + 1) @(negedge clk);
    if (windows_checked != checked + PLACEMENT_SLICES)
      fail($sformatf(
           "window %0d, lead %0d: %0d windows checked in a frame, expected %0d",
           window,
           lead,
           windows_checked - checked,
           PLACEMENT_SLICES
           ));
    if (late_pose_count != late) fail($sformatf("window %0d, lead %0d: late pose", window, lead));
    for (int unsigned n = first; n < start_cycle.size(); n++) begin
      if (start_pose[n] !== make_pose(start_boundary[n] - 1)) begin
        fail($sformatf(
             "window %0d, lead %0d: slice %0d did not take the pose of cycle %0d",
             window,
             lead,
             start_index[n],
             start_boundary[n] - 1
             ));
      end
    end
    check_starts(first, PLACEMENT_V_TOTAL, 1'b0);
  endtask

  // Pose window placement against the model, for lines of N or N + 1 cycles
  task automatic scenario_placement();
    int unsigned fractions[3] = '{0, 370, 930};
    int unsigned windows[18] = '{
        1,
        2,
        1,
        3,
        99,
        100,
        101,
        150,
        199,
        250,
        1,
        1,
        100,
        101,
        300,
        400,
        350,
        1
    };
    int unsigned leads[18] = '{
        0,
        0,
        1,
        2,
        0,
        0,
        0,
        10,
        0,
        0,
        99,
        100,
        100,
        100,
        700,
        350,
        2900,
        3100
    };
    int unsigned checked;
    scenario             = "placement";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    setup_slice_cycles   = 300;
    eye_slice_cycles     = 200;
    display_next_v_total = PLACEMENT_V_TOTAL;
    committed            = timing(PLACEMENT_HEIGHT, PLACEMENT_V_TOTAL, 2, 0, 1);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    pose_stream = 1'b1;
    checked     = windows_checked;
    foreach (fractions[f]) begin
      line_fraction = fractions[f];
      foreach (windows[k]) placement_frame(windows[k], leads[k]);
    end

    // Lines of 348 and 349 cycles, as slots at 351/425 of the clock give
    line_length   = 348;
    line_fraction = 718;
    placement_frame(1, 0);
    placement_frame(2, 0);
    placement_frame(20, 0);
    placement_frame(400, 100);
    placement_frame(500, 600);
    pose_stream = 1'b0;
    pose_valid = 1'b0;
    line_length = 100;
    line_fraction = 0;
    $display("tb_frame_ctrl: %0d pose windows placed as the model places them",
             windows_checked - checked);
  endtask

  // N_S changed by one line shortly before slice 2's window, at eight places.
  // POSE_WINDOW 201 puts the window 2 lines back at N_S 101 and 3 at 100.
  task automatic short_line_frames(int unsigned early_line, int early_adjust, int late_adjust);
    int unsigned checked;
    int unsigned late;
    checked = windows_checked;
    late    = late_pose_count;
    for (int unsigned position = 1; position <= 8; position++) begin
      wait_line(PLACEMENT_LINE);
      line_adjust.delete();
      line_adjust[early_line] = early_adjust;
      line_adjust[2*SLICE_ROWS-2-position] = late_adjust;
      wait_line(early_line + 4);
      placement_check = 1'b1;
      wait_line(2 * SLICE_ROWS + 6);
      placement_check = 1'b0;
      while (window_due) @(negedge clk);
    end
    line_adjust.delete();
    if (windows_checked != checked + 8)
      fail($sformatf(
           "%0d windows checked around a change of N_S, expected 8", windows_checked - checked));
    if (late_pose_count != late) fail("late pose around a change of N_S");
  endtask

  task automatic scenario_short_line();
    scenario             = "short_line";
    line_length          = 101;
    line_fraction        = 0;
    display_next_v_total = PLACEMENT_V_TOTAL;
    committed            = timing(PLACEMENT_HEIGHT, PLACEMENT_V_TOTAL, 2, 0, 201);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    pose_stream = 1'b1;
    wait_line(PLACEMENT_HEIGHT);

    // A line of 103 cycles restarts N_S, the next brings it to 101, and a line
    // of 100 then lowers it. A window found due a line late opens at once.
    short_line_frames(40, 2, -1);

    // N_S at 100, then raised by a line of 103 cycles. Two lines can then find
    // the window due, and it opens once.
    short_line_frames(40, -1, 2);
    pose_stream = 1'b0;
    pose_valid  = 1'b0;
    line_length = 100;
    $display("tb_frame_ctrl: windows placed around changes of N_S, %0d outside the bound",
             windows_unbounded);
  endtask

  // A take at a running take point raises H from 32 to 96. Lines 33 to 139
  // of the frame that is taken in are its blanking, so row 64 of a line
  // there is no boundary, line 96 is no take point, and the new frame keeps
  // its row pairs and takes a pose at every one of its boundaries.
  task automatic scenario_size_taller();
    int unsigned first;
    int unsigned abandons;
    int unsigned late;
    int unsigned windows;
    scenario             = "size_taller";
    line_length          = 126;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    setup_slice_cycles   = 300;
    eye_slice_cycles     = 200;
    display_next_v_total = 140;
    committed            = timing(32, 140, 16, 85, 1262);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 400000);
    wait_slice(0, 400000);
    pose_stream = 1'b1;
    wait_line(8);
    committed = timing(96, 140, 16, 85, 1262);
    abandons  = abandon_count;
    late      = late_pose_count;
    wait_line(33);
    if (take_count == 0) fail("no take at the take point");
    windows = window_rises;
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    wait_slice(2, 100000);
    check_order(first, 3);
    check_starts(first, 140, 1'b0);
    if (window_rises != windows + 3)
      fail($sformatf("%0d pose windows up to slice 2, expected 3", window_rises - windows));
    for (int unsigned n = first; n < first + 3; n++) begin
      if (start_pose[n] !== make_pose(start_boundary[n] - 1)) begin
        fail($sformatf(
             "slice %0d did not take the pose of cycle %0d", start_index[n], start_boundary[n] - 1
             ));
      end
    end
    wait_line(100);
    if (abandon_count != abandons) fail("row pairs abandoned after the taller take");
    if (late_pose_count != late) fail("late pose after the taller take");
    if (timing_error_count != 0) fail("timing error after the taller take");

    // And the frame after it
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    wait_slice(2, 100000);
    check_order(first, 3);
    check_starts(first, 140, 1'b0);
    pose_stream = 1'b0;
    pose_valid  = 1'b0;
    $display("tb_frame_ctrl: H raised from 32 to 96 at a running take point");
  endtask

  // After a core reset with ENABLE low, ENABLE rises 113 cycles after the
  // first cycle of slice 0's window. Lines of 99 cycles, LEAD_CYCLES 11 and
  // POSE_WINDOW 2,274 put that window 23 lines back, 14 cycles into line 275.
  // The window began before the take, so that frame is skipped with the
  // window closed. It takes again at its own take point, and the next frame
  // is produced from that take.
  task automatic scenario_reset_take_in_window();
    int unsigned window_first;
    int unsigned boundary;
    int unsigned ready;
    int unsigned starts;
    int unsigned first;
    int unsigned takes;
    int unsigned frames;
    scenario             = "reset_take_in_window";
    line_length          = 99;
    line_fraction        = 0;
    setup_frame_cycles   = 20;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 11, 2274);
    enable               = 1'b0;
    wait_line(0);
    core_reset();
    pose_stream = 1'b1;
    wait_line(275);
    window_first = cycle + 14;
    boundary     = cycle + 23 * line_length + 11;
    starts       = start_cycle.size();
    takes        = take_count;
    frames       = frame_event_count;
    while (cycle < window_first + 113) @(negedge clk);
    enable = 1'b1;
    ready  = 0;
    while (cycle < boundary + START_DELAY + 1) begin
      @(negedge clk);
      if (pose_ready) ready++;
    end
    if (take_count != takes + 1) fail($sformatf("%0d takes, expected 1", take_count - takes));
    if (work_done_cycle >= boundary) fail("take work not done before the boundary");
    if (ready != 0)
      fail($sformatf("pose port ready for %0d cycles in a window begun before the take", ready));
    if (start_cycle.size() != starts)
      fail("slice set up in a frame whose window began before the take");
    wait_line(10);
    if (eye_running) fail("running in the skipped frame");

    // The skipped frame takes at line H, and that take arms the next frame
    wait_line(256);
    if (take_count != takes + 1)
      fail($sformatf(
           "%0d takes before the skipped frame's take point, expected 1", take_count - takes));
    wait_line(257);
    if (take_count != takes + 2) fail("no take at the skipped frame's take point");

    // The frame after it is produced from its own boundary
    boundary = boundary + 300 * line_length;
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (start_boundary[first] != boundary)
      fail($sformatf(
           "slice 0 set up for boundary %0d, expected %0d", start_boundary[first], boundary));
    if (start_pose[first] !== make_pose(boundary - 1))
      fail($sformatf("slice 0 did not take the pose of cycle %0d", boundary - 1));
    if (take_count != takes + 2)
      fail($sformatf("%0d takes up to the produced frame, expected 2", take_count - takes));
    if (frame_event_count != frames + 2)
      fail($sformatf(
           "%0d frame events up to the produced frame, expected 2", frame_event_count - frames));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    pose_stream        = 1'b0;
    pose_valid         = 1'b0;
    setup_frame_cycles = 800;
    $display("tb_frame_ctrl: ENABLE after a core reset inside slice 0's window skipped that frame");
  endtask

  // A take at the take point changes V_TOTAL from 300 (to 280 unless given)
  // and can change H. Its copy outlasts the blanking, which raises
  // TIMING_ERROR, and completes copy_offset cycles from the strobe of the next
  // line 0. That line 0 has passed, so the new timing applies at once to every
  // frame after the take, and H sets the slices of the frame already produced.
  task automatic scenario_late_copy();
    int unsigned offset_value;
    int          copy_offset;
    int unsigned height;
    int unsigned v_total;
    int unsigned slices;
    int unsigned request_delay;
    int unsigned take_line;
    int unsigned line_zero;
    int unsigned errors_before;
    int unsigned first;
    int unsigned take_first;
    int unsigned boundary;
    scenario             = "late_copy";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    copy_offset          = 0;
    height               = 256;
    v_total              = 280;
    if ($value$plusargs("copy_offset=%d", offset_value)) copy_offset = int'(offset_value);
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("v_total=%d", v_total));
    slices = height / SLICE_ROWS;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(0, 200000);

    // Delay from the take point to the request, from a frame on the old timing
    wait_line(256);
    wait_line(258);
    request_delay = take_request_cycle - line_start_cycle[256];

    // The next frame is taken with the new timing
    wait_line(8);
    committed = timing(height, v_total, 2, 10, 150);
    display_next_v_total = v_total;
    wait_line(255);
    @(negedge clk);
    take_line = line_start_cycle[255] + line_length;
    line_zero = take_line + (300 - 256) * line_length;
    take_cycles = int'(line_zero) + copy_offset - int'(take_line + request_delay) - 1;
    errors_before = timing_error_count;
    wait_line(10);
    if (line_start_cycle[0] != line_zero) fail("line 0 not where the take was timed");
    if (take_done_cycle != int'(line_zero) + copy_offset)
      fail($sformatf(
           "take done at %0d, %0d cycles from line 0, not the case intended",
           take_done_cycle,
           take_done_cycle - int'(line_zero)
           ));
    take_cycles = TAKE_CYCLES;

    // The frame after the take starts slice 0 when its work is done
    wait_slice(slices - 1, 100000);
    first = start_cycle.size() - slices;
    take_first = first;
    check_order(first, slices);
    if (start_cycle[first] != work_done_cycle + START_DELAY)
      fail("slice 0 did not start when the work was done");
    check_starts(first + 1, v_total, 1'b0);

    // The two frames after it, with slice 0 at line 278 of the frame before
    for (int unsigned frame = 1; frame <= 2; frame++) begin
      boundary = line_zero + (frame * v_total - 2) * line_length + 10;
      wait_slice(slices - 1, 100000);
      first = start_cycle.size() - slices;
      if (first != take_first + frame * slices)
        fail($sformatf(
             "%0d slice starts before frame %0d after the take, expected %0d",
             first - take_first,
             frame,
             frame * slices
             ));
      check_order(first, slices);
      if (start_boundary[first] != boundary)
        fail($sformatf(
             "frame %0d after the take: slice 0 set up for boundary %0d, expected %0d",
             frame,
             start_boundary[first],
             boundary
             ));
      check_starts(first, v_total, 1'b0);
    end
    if (timing_error_count != errors_before + 1)
      fail($sformatf("%0d timing errors, expected 1", timing_error_count - errors_before));
    $display("tb_frame_ctrl: copy done %0d cycles from line 0, V_TOTAL %0d and H %0d at once",
             copy_offset, v_total, height);
  endtask

  // ENABLE falls after the take point, while the take waits for a frame
  // still in production. The take is not asked for, the armed frame is not
  // produced, and the engine stops at the next slice 0 boundary.
  task automatic scenario_enable_cancel();
    int unsigned takes;
    int unsigned starts;
    int unsigned frames;
    int unsigned setups;
    int unsigned ready;
    scenario             = "enable_cancel";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(0, 200000);

    // Slice 7 held in the eyes until the abandon at line H + 1
    eye_stall_slice  = 7;
    eye_stall_cycles = 1000000;
    wait_line(256);
    repeat (10) @(negedge clk);
    if (take_req || (take_busy != 0)) fail("take asked for while the frame is in production");
    takes  = take_count;
    starts = eye_start_count;
    frames = frame_event_count;
    setups = start_cycle.size();
    enable = 1'b0;
    wait_line(257);
    repeat (2) @(negedge clk);
    if (abandon_count != 1) fail("no abandon one line after the take point");
    eye_stall_slice = -1;
    pose_stream     = 1'b1;

    // The frame after the take point is neither taken nor produced
    wait_line(0);
    ready_cycles_until(250, ready);
    if (take_count != takes) fail("take after ENABLE fell before the request");
    if (eye_start_count != starts) fail("frame started after ENABLE fell before the request");
    if (frame_event_count != frames) fail("frame event after ENABLE fell before the request");
    if (start_cycle.size() != setups) fail("slice set up in a frame whose take was cancelled");
    if (eye_running) fail("running in a frame whose take was cancelled");
    if (ready != 0)
      fail($sformatf("pose port ready for %0d cycles in a frame not produced", ready));
    pose_stream = 1'b0;
    pose_valid = 1'b0;

    // ENABLE high again takes at once
    enable = 1'b1;
    wait_slice(7, 200000);
    if (eye_start_count != starts + 1) fail("no take after ENABLE rose again");
    $display("tb_frame_ctrl: ENABLE low before the request cancelled the take");
  endtask

  // ENABLE rising after slice 0's boundary while stopped. The frame of that
  // boundary is skipped, takes again at its own take point, and the frame
  // after it is produced from that take.
  task automatic scenario_enable_after_boundary();
    int unsigned first;
    int unsigned takes;
    int unsigned frames;
    int unsigned boundary;
    scenario             = "enable_after_boundary";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    enable = 1'b0;
    wait_line(0);
    wait_line(0);
    if (eye_running) fail("engine not stopped");
    wait_line(300 - 2 + 1);
    takes  = take_count;
    frames = frame_event_count;
    enable = 1'b1;
    wait_line(0);
    if (take_count != takes + 1) fail("no immediate take");
    @(negedge clk);
    boundary = line_start_cycle[0] + 298 * line_length + active.lead_cycles;
    wait_line(250);
    if (eye_running) fail("running in the skipped frame");
    wait_line(257);
    if (take_count != takes + 2) fail("no take at the skipped frame's take point");
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (start_boundary[first] != boundary)
      fail($sformatf(
           "slice 0 set up for boundary %0d, expected %0d", start_boundary[first], boundary));
    if (frame_event_count != frames + 2)
      fail($sformatf(
           "%0d frame events up to the produced frame, expected 2", frame_event_count - frames));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    $display("tb_frame_ctrl: ENABLE after slice 0's boundary took again at the skipped frame");
  endtask

  // The engine stops on an active copy with POSE_WINDOW 150, and a commit
  // raises it to 3,000, which puts slice 0's window 30 lines back, 10 cycles
  // into line 268. ENABLE rises at line 270, after that first cycle, and the
  // take's work is done long before the window that the old copy placed. The
  // new copy finds the window overdue, so that frame is skipped with the
  // window closed, and the frame after it is produced from the take at the
  // skipped frame's take point.
  task automatic scenario_copy_window();
    int unsigned first;
    int unsigned takes;
    int unsigned frames;
    int unsigned starts;
    int unsigned ready;
    int unsigned boundary;
    scenario             = "copy_window";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 20;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    enable = 1'b0;
    wait_line(0);
    wait_line(0);
    if (eye_running) fail("engine not stopped");
    committed = timing(256, 300, 2, 10, 3000);
    wait_line(270);
    pose_stream = 1'b1;
    takes       = take_count;
    frames      = frame_event_count;
    starts      = start_cycle.size();
    enable      = 1'b1;
    boundary    = cycle + 28 * line_length + 10;
    ready       = 0;
    while (cycle < boundary + START_DELAY + 1) begin
      @(negedge clk);
      if (pose_ready) ready++;
    end
    if (take_count != takes + 1) fail($sformatf("%0d takes, expected 1", take_count - takes));
    if (active.pose_window != 3000) fail("take did not load the new copy");
    if (ready != 0)
      fail($sformatf("pose port ready for %0d cycles in a window begun before the take", ready));
    if (start_cycle.size() != starts)
      fail("slice set up in a frame whose window began before the take");
    wait_line(10);
    if (eye_running) fail("running in the skipped frame");

    // The skipped frame takes at line H, and that take arms the next frame
    wait_line(257);
    if (take_count != takes + 2) fail("no take at the skipped frame's take point");
    boundary = boundary + 300 * line_length;
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (start_boundary[first] != boundary)
      fail($sformatf(
           "slice 0 set up for boundary %0d, expected %0d", start_boundary[first], boundary));
    if (start_pose[first] !== make_pose(boundary - 1))
      fail($sformatf("slice 0 did not take the pose of cycle %0d", boundary - 1));
    if (frame_event_count != frames + 2)
      fail($sformatf(
           "%0d frame events up to the produced frame, expected 2", frame_event_count - frames));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    pose_stream        = 1'b0;
    pose_valid         = 1'b0;
    setup_frame_cycles = 800;
    $display("tb_frame_ctrl: a window overdue with the new copy skipped the taken frame");
  endtask

  // ENABLE falls for a few cycles after the take point and rises again while
  // the engine still runs. The take in flight is discarded before the rise,
  // or cancelled before its request where the frame is still in production.
  // The engine stops at slice 0's boundary with ENABLE high and takes again
  // at once. The frame of that boundary is skipped, and the frame after it is
  // produced from the take at the skipped frame's take point.
  task automatic scenario_enable_blip();
    int unsigned takes;
    int unsigned starts;
    int unsigned frames;
    int unsigned boundary;
    int unsigned first;
    bit          cancel;
    scenario             = "enable_blip";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    cancel               = $test$plusargs("cancel");
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(0, 200000);
    if (cancel) begin
      eye_stall_slice  = 7;
      eye_stall_cycles = 1000000;
    end else begin
      take_cycles  = 500;
      discard_next = 1'b1;
    end
    wait_line(256);
    repeat (20) @(negedge clk);
    if (cancel && (take_req || (take_busy != 0)))
      fail("take asked for while the frame is in production");
    if (!cancel && (take_busy == 0)) fail("take not in flight, not the case intended");
    takes  = take_count;
    starts = eye_start_count;
    frames = frame_event_count;
    enable = 1'b0;
    repeat (5) @(negedge clk);
    while (take_busy != 0) @(negedge clk);
    repeat (3) @(negedge clk);
    enable = 1'b1;
    if (cancel) wait_line(257);
    eye_stall_slice = -1;
    take_cycles     = TAKE_CYCLES;

    // Stopped at slice 0's boundary, then an immediate take
    wait_line(0);
    boundary = line_start_cycle[boundary_line(0, active, display_v_total)] + active.lead_cycles;
    if (take_count != takes + 1)
      fail($sformatf("%0d takes at the stop, expected 1", take_count - takes));
    if ((take_request_cycle <= boundary) || (take_request_cycle > boundary + 10))
      fail($sformatf(
           "take asked for at %0d, expected just after the boundary at %0d",
           take_request_cycle,
           boundary
           ));
    wait_line(100);
    if (eye_running) fail("running in the frame of the boundary that stopped the engine");

    // The frame after it is produced
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (start_boundary[first] != boundary + 300 * line_length)
      fail($sformatf(
           "slice 0 set up for boundary %0d, expected %0d",
           start_boundary[first],
           boundary + 300 * line_length
           ));
    wait_slice(7, 100000);
    check_order(first, 8);
    if (take_count != takes + 2) fail("no take at the skipped frame's take point");
    if (eye_start_count != starts + 2) fail("no frame started after the immediate take");
    if (frame_event_count != frames + 2)
      fail($sformatf("%0d frame events, expected 2", frame_event_count - frames));
    $display("tb_frame_ctrl: ENABLE low and high while running took again at the stop (%s)",
             cancel ? "cancelled" : "discarded");
  endtask

  // A core reset released with ENABLE high just before line 0's strobe, which
  // frame control sees in its first cycle out of reset. The take at the
  // release comes before that line 0, whose frame lost slice 0's boundary in
  // the reset, so that frame is skipped. It takes again at its own take
  // point, and the frame after it is produced.
  task automatic scenario_reset_line_zero();
    int unsigned release_cycle;
    int          line_offset;
    int unsigned takes;
    int unsigned first;
    int unsigned boundary;
    scenario             = "reset_line_zero";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 10, 150);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_line(299);
    repeat (96) @(negedge clk);
    takes = take_count;
    core_reset();
    release_cycle = cycle;
    wait_line(1);
    line_offset = int'(line_start_cycle[0]) - int'(release_cycle);
    if (line_offset != 0)
      fail($sformatf("line 0 %0d cycles after the release, not the case intended", line_offset));
    if (take_count != takes + 1)
      fail($sformatf("%0d takes at the release, expected 1", take_count - takes));
    wait_line(100);
    if (eye_running) fail("running in the frame that began at the release");
    if (start_cycle.size() != 0) fail("slice set up in the frame that began at the release");
    wait_line(257);
    if (take_count != takes + 2) fail("no take at the skipped frame's take point");
    boundary = line_start_cycle[0] + 298 * line_length + 10;
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (start_boundary[first] != boundary)
      fail($sformatf(
           "slice 0 set up for boundary %0d, expected %0d", start_boundary[first], boundary));
    if (frame_event_count != 2)
      fail($sformatf("%0d frame events up to the produced frame, expected 2", frame_event_count));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    $display("tb_frame_ctrl: line 0 in the first cycle after a core reset skipped its frame");
  endtask

  // Slice 0's boundary 2,500 cycles after the start of line 298, in line 23
  // of the next frame. A core reset is released in line 297 with ENABLE high,
  // and V_TOTAL arrives with the take before line 298, whose strobe is still
  // not predicted. The take's work is done long before the window, which
  // begins 150 cycles before the boundary, so that frame is produced.
  task automatic scenario_blind_boundary();
    int unsigned first;
    int unsigned boundary;
    int unsigned ready;
    int unsigned takes;
    scenario             = "blind_boundary";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 300;
    committed            = timing(256, 300, 2, 2500, 150);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_line(297);
    repeat (40) @(negedge clk);
    takes = take_count;
    core_reset();
    pose_stream = 1'b1;
    wait_line(298);
    boundary = cycle + 2500;
    if (take_count != takes + 1)
      fail("take not done before the boundary's line, not the case intended");
    ready_cycles_until(10, ready);
    if (take_count != takes + 1) fail($sformatf("%0d takes, expected 1", take_count - takes));
    wait_slice(0, 100000);
    first = start_cycle.size() - 1;
    if (start_boundary[first] != boundary)
      fail($sformatf(
           "slice 0 set up for boundary %0d, expected %0d", start_boundary[first], boundary));
    if (start_cycle[first] != boundary + START_DELAY)
      fail($sformatf("slice 0 started at %0d, boundary at %0d", start_cycle[first], boundary));
    if (start_pose[first] !== make_pose(boundary - 1))
      fail($sformatf("slice 0 did not take the pose of cycle %0d", boundary - 1));
    if (window_rise != boundary - 150)
      fail($sformatf("window opened at %0d, expected %0d", window_rise, boundary - 150));
    if (frame_event_count != 1)
      fail($sformatf("%0d frame events up to the produced frame, expected 1", frame_event_count));
    wait_slice(7, 100000);
    check_order(first, 8);
    check_starts(first, 300, 1'b0);
    if (late_pose_count != 0) fail($sformatf("%0d late poses", late_pose_count));
    pose_stream = 1'b0;
    pose_valid  = 1'b0;
    $display("tb_frame_ctrl: slice 0's boundary after line 0 counted from a strobe not predicted");
  endtask

  // A 32 x 32 display whose take point is line 32. An APB reset 13 cycles
  // after the take point's strobe reaches frame control as ENABLE low two
  // cycles later, and software writes CTRL again 180 cycles after that. The
  // take in flight is discarded, or with +cancel the take waiting for the
  // frame in production is cancelled. ENABLE is high again while the engine
  // still runs, so the engine stops at slice 0's boundary and takes at once.
  // The frame of that boundary is skipped and frames resume after it.
  task automatic scenario_apb_reset();
    int unsigned takes;
    int unsigned starts;
    int unsigned frames;
    int unsigned rises;
    int unsigned boundary;
    int unsigned first;
    int unsigned take_point;
    bit          cancel;
    scenario             = "apb_reset";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 200;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 40;
    committed            = timing(32, 40, 2, 10, 150);
    committed.width      = COORD_W'(32);
    enable               = 1'b1;
    cancel               = $test$plusargs("cancel");
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    wait_slice(0, 200000);
    if (cancel) begin
      eye_stall_slice  = 0;
      eye_stall_cycles = 1000000;
    end else begin
      discard_next = 1'b1;
    end
    wait_line(32);
    take_point = cycle;
    repeat (15) @(negedge clk);
    if (cancel && (take_req || (take_busy != 0)))
      fail("take asked for while the frame is in production");
    if (!cancel && ((take_busy == 0) || (take_request_cycle != take_point + 2)))
      fail("take not in flight two cycles after the take point, not the case intended");
    takes  = take_count;
    starts = eye_start_count;
    frames = frame_event_count;
    enable = 1'b0;
    repeat (180) @(negedge clk);
    if (take_busy != 0) fail("take still in flight when ENABLE is written again");
    if (take_count != takes) fail("take completed across the APB reset");
    if (!eye_running) fail("engine stopped before ENABLE is written again, not the case intended");
    enable          = 1'b1;
    eye_stall_slice = -1;

    // Stopped at slice 0's boundary with ENABLE high, then an immediate take
    wait_line(0);
    boundary = line_start_cycle[38] + 10;
    if (take_count != takes + 1)
      fail($sformatf("%0d takes at the stop, expected 1", take_count - takes));
    if ((take_request_cycle <= boundary) || (take_request_cycle > boundary + 10))
      fail($sformatf(
           "take asked for at %0d, expected just after the boundary at %0d",
           take_request_cycle,
           boundary
           ));
    wait_line(16);
    if (eye_running) fail("running in the frame of the boundary that stopped the engine");

    // Frames resume from the take at the skipped frame's take point
    rises = window_rises;
    wait_slice(0, 20000);
    first = start_cycle.size() - 1;
    if (start_boundary[first] != boundary + 40 * line_length)
      fail($sformatf(
           "slice 0 set up for boundary %0d, expected %0d",
           start_boundary[first],
           boundary + 40 * line_length
           ));
    if (window_rises != rises + 1) fail("no pose window before the resumed frame");
    wait_line(16);
    if (!eye_running) fail("not running in the resumed frame");
    wait_slice(0, 20000);
    if (take_count != takes + 3)
      fail($sformatf("%0d takes up to the second resumed frame, expected 3", take_count - takes));
    if (eye_start_count != starts + 3)
      fail($sformatf("%0d frame starts, expected 3", eye_start_count - starts));
    if (frame_event_count != frames + 3)
      fail($sformatf("%0d frame events, expected 3", frame_event_count - frames));
    check_starts(first, 40, 1'b0);
    $display("tb_frame_ctrl: ENABLE written again after an APB reset resumed frames (%s)",
             cancel ? "cancelled" : "discarded");
  endtask

  // A 64 x 32 display with slice 0's boundary one line after the take point
  // (V_TOTAL = H + LEAD_LINES + 1, LEAD_CYCLES 24, POSE_WINDOW 11). The take's
  // copy completes 123 cycles after the take point, so frame start is
  // followed in the next cycle by TIMING_ERROR, and slice 0 is set up when
  // the work is done.
  task automatic scenario_start_timing_error();
    int unsigned take_point;
    int unsigned errors_before;
    int unsigned adjacent_before;
    scenario             = "start_timing_error";
    line_length          = 100;
    line_fraction        = 0;
    setup_frame_cycles   = 50;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 35;
    committed            = timing(32, 35, 2, 24, 11);
    committed.width      = COORD_W'(64);
    enable               = 1'b1;
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);
    take_cycles = 120;
    for (int unsigned frame = 0; frame < 3; frame++) begin
      errors_before   = timing_error_count;
      adjacent_before = start_error_count;
      wait_line(32);
      take_point = cycle;
      wait_slice(0, 20000);
      if (take_done_cycle != int'(take_point) + 123)
        fail($sformatf(
             "copy completed %0d cycles after the take point, not the case intended",
             take_done_cycle - int'(take_point)
             ));
      if (timing_error_count != errors_before + 1)
        fail($sformatf("%0d timing errors, expected 1", timing_error_count - errors_before));
      if (start_error_count != adjacent_before + 1)
        fail("timing error not in the cycle after frame start");
      if (start_cycle[$] != work_done_cycle + START_DELAY)
        fail("slice 0 did not start when the work was done");
    end
    take_cycles = TAKE_CYCLES;
    $display("tb_frame_ctrl: frame start followed by TIMING_ERROR in %0d frames",
             start_error_count);
  endtask

  // ---------------------------------------------------------------------------
  // Takes that remove or move the boundary of a placed window
  // ---------------------------------------------------------------------------
  // Lines of 197 cycles, LEAD_CYCLES 61 and POSE_WINDOW 71 place every window
  // one line before its boundary's line, from exactly b - 71.
  localparam int unsigned MOVE_LINE = 197;
  localparam int unsigned MOVE_LEAD_CYCLES = 61;
  localparam int unsigned MOVE_WINDOW = 71;

  // Ready cycles and window rises up to a given cycle
  task automatic watch_windows(int unsigned until_cycle, output int unsigned ready,
                               output int unsigned rises, output int first, output int last);
    ready = 0;
    rises = 0;
    first = -1;
    last  = -1;
    while (cycle < until_cycle) begin
      @(negedge clk);
      if (pose_ready) begin
        if (!pose_ready_q) rises++;
        if (first < 0) first = int'(cycle);
        last = int'(cycle);
        ready++;
      end
    end
  endtask

  // Checks the single window before boundary b and the slice 0 setup it feeds
  task automatic check_moved_window(int unsigned boundary, int unsigned window, int unsigned ready,
                                    int unsigned rises, int first, int last);
    if ((rises != 1) || (ready != window) || (first != int'(boundary - window)) ||
        (last != int'(boundary) - 1))
      fail($sformatf(
           "%0d windows, ready for %0d cycles from %0d to %0d, expected one from %0d to %0d",
           rises,
           ready,
           first,
           last,
           boundary - window,
           boundary - 1
           ));
  endtask

  // The engine is stopped on a 64 x 128 copy with V_TOTAL 170 and LEAD_LINES
  // 24, so slice 1's boundary is in line 8 and its window begins in line 7,
  // or in line 6 where POSE_WINDOW 268 puts it two lines back. ENABLE rises
  // at the end of line 5 with a committed 64 x 32 copy and V_TOTAL 74, which
  // has no slice 1. The copy completes 35 cycles after the start of line 6,
  // after the decode of line 7 was made with the old copy. Slice 0's window of
  // the new copy must open exactly, and the frame after it must be produced
  // with the pose of cycle b - 1.
  task automatic scenario_take_removes_boundary();
    int unsigned window;
    int unsigned back;
    int unsigned boundary;
    int unsigned ready;
    int unsigned rises;
    int          first;
    int          last;
    int unsigned late;
    int unsigned starts;
    int unsigned takes;
    int          copy_delay;
    scenario             = "take_removes_boundary";
    line_length          = MOVE_LINE;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 170;
    committed            = timing(128, 170, 24, MOVE_LEAD_CYCLES, MOVE_WINDOW);
    enable               = 1'b1;
    window               = MOVE_WINDOW;
    void'($value$plusargs("window=%d", window));
    back                  = (window - MOVE_LEAD_CYCLES + MOVE_LINE - 1) / MOVE_LINE;
    committed.pose_window = 16'(window);
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);

    // Stop after this frame and stay stopped into the next
    enable = 1'b0;
    wait_line(0);
    wait_line(0);
    if (eye_running) fail("engine not stopped");
    wait_line(5);
    @(negedge clk);
    while (cycle + 7 < line_start_cycle[5] + MOVE_LINE) @(negedge clk);

    // The copy is timed from the delay of the request after ENABLE
    committed            = timing(32, 74, 24, MOVE_LEAD_CYCLES, window);
    display_v_total      = 74;
    display_next_v_total = 74;
    take_cycles          = 38;
    late                 = late_pose_count;
    starts               = start_cycle.size();
    takes                = take_count;
    pose_stream          = 1'b1;
    enable               = 1'b1;
    wait_line(7);
    copy_delay = take_done_cycle - int'(line_start_cycle[6]);
    if ((take_count != takes + 1) || (copy_delay != 35))
      fail($sformatf(
           "copy done %0d cycles after the start of line 6, not the case intended", copy_delay));

    // Slice 0's boundary of the new copy is in line 74 - 24
    wait_line(50 - back);
    @(negedge clk);
    boundary = line_start_cycle[50-back] + back * MOVE_LINE + MOVE_LEAD_CYCLES;
    watch_windows(boundary + 1, ready, rises, first, last);
    check_moved_window(boundary, window, ready, rises, first, last);
    wait_slice(0, 10000);
    if ((start_cycle.size() != starts + 1) || (start_boundary[starts] != boundary))
      fail($sformatf("slice 0 not set up for the boundary at %0d", boundary));
    else if (start_pose[starts] !== make_pose(boundary - 1))
      fail($sformatf("slice 0 did not take the pose of cycle %0d", boundary - 1));
    if (!eye_running) fail("frame after the take not produced");
    if (late_pose_count != late)
      fail($sformatf("%0d late poses, expected none", late_pose_count - late));
    pose_stream = 1'b0;
    pose_valid  = 1'b0;
    take_cycles = TAKE_CYCLES;
    $display("tb_frame_ctrl: copy %0d cycles into line 6 removed slice 1, window %0d exact",
             copy_delay, window);
  endtask

  // A running engine on the same timing takes a copy with LEAD_LINES 20 at
  // its take point. The copy completes copy_delay cycles after the start of
  // line 145, where the window of the old slice 0 boundary in line 146 was
  // placed, and at a copy_delay of 188 has already opened. The boundary moves
  // to line 150, the old window closes before line 146, and the window of the
  // new boundary must open exactly.
  task automatic scenario_take_moves_boundary();
    int unsigned copy_delay;
    int unsigned request_delay;
    int unsigned boundary;
    int unsigned ready;
    int unsigned rises;
    int          first;
    int          last;
    int unsigned late;
    int unsigned errors_before;
    int unsigned starts;
    scenario             = "take_moves_boundary";
    line_length          = MOVE_LINE;
    line_fraction        = 0;
    setup_frame_cycles   = 800;
    take_cycles          = TAKE_CYCLES;
    display_next_v_total = 170;
    committed            = timing(128, 170, 24, MOVE_LEAD_CYCLES, MOVE_WINDOW);
    enable               = 1'b1;
    copy_delay           = 35;
    void'($value$plusargs("copy_delay=%d", copy_delay));
    wait_line(0);
    core_reset();
    wait_slice(0, 200000);

    // Delay from the take point to the request, from a frame on the old timing
    wait_line(130);
    request_delay = take_request_cycle - line_start_cycle[128];
    wait_slice(0, 200000);

    // The copy of the next take point completes in line 145
    committed = timing(128, 170, 20, MOVE_LEAD_CYCLES, MOVE_WINDOW);
    wait_line(127);
    @(negedge clk);
    take_cycles   = (145 - 128) * MOVE_LINE + copy_delay - request_delay - 1;
    late          = late_pose_count;
    errors_before = timing_error_count;
    pose_stream   = 1'b1;
    wait_line(146);
    if (take_done_cycle != int'(line_start_cycle[145] + copy_delay))
      fail($sformatf(
           "copy done %0d cycles after the start of line 145, not the case intended",
           take_done_cycle - int'(line_start_cycle[145])
           ));
    take_cycles = TAKE_CYCLES;

    // Slice 0's boundary moves from line 146 to line 150
    starts = start_cycle.size();
    boundary = line_start_cycle[145] + 5 * MOVE_LINE + MOVE_LEAD_CYCLES;
    watch_windows(boundary + 1, ready, rises, first, last);
    check_moved_window(boundary, MOVE_WINDOW, ready, rises, first, last);
    wait_slice(3, 200000);
    if (start_cycle.size() != starts + 4) begin
      fail($sformatf("%0d slice starts after the take, expected 4", start_cycle.size() - starts));
    end else begin
      check_order(starts, 4);
      check_starts(starts, 170, 1'b0);
      if (start_boundary[starts] != boundary)
        fail($sformatf(
             "slice 0 set up for boundary %0d, expected %0d", start_boundary[starts], boundary));
      if (start_pose[starts] !== make_pose(boundary - 1))
        fail($sformatf("slice 0 did not take the pose of cycle %0d", boundary - 1));
    end
    if (late_pose_count != late)
      fail($sformatf("%0d late poses, expected none", late_pose_count - late));
    if (timing_error_count != errors_before) fail("timing error after the take");
    pose_stream = 1'b0;
    pose_valid  = 1'b0;
    $display("tb_frame_ctrl: copy %0d cycles into line 145 moved slice 0 to line 150, window exact",
             copy_delay);
  endtask

  initial begin
    string only;
    committed = '0;
    repeat (3) @(negedge clk);

    // One of the later scenarios alone
    if ($value$plusargs("scenario=%s", only)) begin
      case (only)
        "size_taller": scenario_size_taller();
        "reset_take_in_window": scenario_reset_take_in_window();
        "late_copy": scenario_late_copy();
        "enable_cancel": scenario_enable_cancel();
        "enable_after_boundary": scenario_enable_after_boundary();
        "stopped_windows": scenario_stopped_windows();
        "copy_window": scenario_copy_window();
        "enable_blip": scenario_enable_blip();
        "reset_line_zero": scenario_reset_line_zero();
        "blind_boundary": scenario_blind_boundary();
        "apb_reset": scenario_apb_reset();
        "start_timing_error": scenario_start_timing_error();
        "take_removes_boundary": scenario_take_removes_boundary();
        "take_moves_boundary": scenario_take_moves_boundary();
        default: fail($sformatf("no scenario %s", only));
      endcase
      if (errors == 0) $display("PASS tb_frame_ctrl");
      else $display("FAIL tb_frame_ctrl: %0d errors", errors);
      $finish;
    end

    scenario_windows();
    scenario_v_total();
    scenario_busy_bank();
    scenario_timing_error();
    scenario_enable_rise();
    scenario_abandon();
    scenario_enable_fall();
    scenario_reset_mid_frame();
    scenario_enable_skip();
    scenario_stopped_windows();
    scenario_immediate_take();
    scenario_discard();
    scenario_discard_window();
    scenario_default_timing();
    scenario_placement();
    scenario_short_line();
    scenario_size_taller();
    scenario_reset_take_in_window();
    scenario_late_copy();
    scenario_enable_cancel();
    scenario_enable_after_boundary();
    if (errors == 0) $display("PASS tb_frame_ctrl");
    else $display("FAIL tb_frame_ctrl: %0d errors", errors);
    $finish;
  end

endmodule
