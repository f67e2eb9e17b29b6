// =============================================================================
// tb_top_ctl_take_before_window.sv : immediate take just before an old window
// =============================================================================

module tb_top_ctl_take_before_window #(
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
      .TEST_NAME      ("ctl_take_before_window"),
      .WATCHDOG_CYCLES(500_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  // Lines of 197 core cycles at one slot a cycle, so every line lasts N_S
  // and a window begins one line start before its boundary's line, 187
  // cycles after that start, and lasts exactly POSE_WINDOW cycles.
  localparam int WIDTH = 64;
  localparam int HEIGHT = 32;
  localparam int H_TOTAL = 197;
  localparam int LEAD_CYCLES = 61;
  localparam int POSE_WINDOW = 71;
  localparam logic [29:0] BACKGROUND = 30'h1C8_3A51;
  localparam logic [31:0] STATUS_TAKE_BUSY = 32'h4;

  // First line after the given one whose start places a slice's boundary
  function automatic int next_boundary_line(input int after, input int height, input int v_total,
                                            input int lead_lines);
    int slice_line;
    for (int line = after + 1; line < v_total; line++) begin
      slice_line = (line + lead_lines) % v_total;
      if (slice_line % 32 == 0 && slice_line < height) return line;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Pose window after the take
  // ---------------------------------------------------------------------------
  bit     recording = 1'b0;
  longint ready_cycles     [$];

  always @(posedge u_env.clk) begin
    if (recording && u_env.rst_n === 1'b1 && u_env.pose_ready === 1'b1)
      ready_cycles.push_back(sb.cycle);
  end

  // Every cycle with pose_ready high from the take up to the boundary must
  // lie in b - POSE_WINDOW to b - 1, and each of them must be there
  task automatic check_window(input int frame);
    longint key;
    longint boundary;
    int     in_window;
    int     outside;
    longint first_outside;
    key = longint'(frame) * 64;
    if (!sb.slice_boundary.exists(key)) begin
      sb.error($sformatf("no boundary of frame %0d slice 0 was seen", frame));
      return;
    end
    boundary = sb.slice_boundary[key];
    in_window = 0;
    outside = 0;
    first_outside = -1;
    foreach (ready_cycles[k]) begin
      if (ready_cycles[k] > boundary) break;
      if (ready_cycles[k] >= boundary - POSE_WINDOW && ready_cycles[k] < boundary) begin
        in_window++;
      end else begin
        if (outside == 0) first_outside = ready_cycles[k];
        outside++;
      end
    end
    $display(
        "FIGURE frame %0d slice 0: boundary at %0d, pose_ready high in %0d of the cycles %0d to %0d and in %0d cycles outside them",
        frame, boundary, in_window, boundary - POSE_WINDOW, boundary - 1, outside);
    if (in_window != POSE_WINDOW || outside != 0)
      sb.error($sformatf(
               "frame %0d slice 0: pose_ready high in %0d of the %0d window cycles %0d to %0d and in %0d other cycles from %0d, expected the window alone",
               frame,
               in_window,
               POSE_WINDOW,
               boundary - POSE_WINDOW,
               boundary - 1,
               outside,
               first_outside
               ));
    key = longint'(frame) * 64;
    $display("FIGURE frame %0d slice 0: pose latched from the handshake at %0d", frame,
             sb.slice_handshake[key]);
    if (sb.slice_handshake[key] < boundary - POSE_WINDOW)
      sb.error($sformatf("frame %0d slice 0: no pose handed over in its window", frame));
  endtask

  // ---------------------------------------------------------------------------
  // Take timing
  // ---------------------------------------------------------------------------
  // STATUS reads from the CTRL write on, placed against the strobe of the
  // line after the take line. TAKE_BUSY clears a few pclk cycles after the
  // core's copy completes.
  task automatic watch_take(input longint strobe, input longint write_start);
    logic   [31:0] value;
    longint        started;
    longint        busy_first;
    longint        busy_last;
    longint        clear_first;
    busy_first  = -1;
    busy_last   = -1;
    clear_first = -1;
    for (int k = 0; k < 40 && clear_first < 0; k++) begin
      started = sb.cycle;
      u_env.u_apb.read(REG_STATUS, value);
      if (value & STATUS_TAKE_BUSY) begin
        if (busy_first < 0) busy_first = started;
        busy_last = started;
      end else if (busy_first >= 0) begin
        clear_first = started;
      end
    end
    $display(
        "FIGURE CTRL write from %0d, TAKE_BUSY seen by reads started %0d to %0d and clear from %0d, cycles after the strobe of line %0d",
        write_start - strobe, busy_first - strobe, busy_last - strobe, clear_first - strobe,
        sb.display_line);
    if (busy_first < 0 || clear_first < 0) sb.error("no STATUS read saw the take begin and end");
    else if (busy_last < strobe || clear_first >= strobe + H_TOTAL)
      sb.error($sformatf(
               "the take ended outside the line after the take line (TAKE_BUSY last seen at %0d, clear at %0d), so the test cannot run",
               busy_last - strobe,
               clear_first - strobe
               ));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    tb_layer_t back;
    tb_layer_t panel;
    int        first_height;
    int        first_v_total;
    int        first_lead_lines;
    int        v_total;
    int        lead_lines;
    int        take_line;
    int        ctrl_lead;
    int        first_boundary;
    int        skipped;
    int        produced;
    longint    take_strobe;
    longint    write_start;

    if (!$value$plusargs("first_height=%d", first_height)) first_height = 128;
    if (!$value$plusargs("first_v_total=%d", first_v_total)) first_v_total = 170;
    if (!$value$plusargs("first_lead_lines=%d", first_lead_lines)) first_lead_lines = 24;
    if (!$value$plusargs("v_total=%d", v_total)) v_total = 74;
    if (!$value$plusargs("lead_lines=%d", lead_lines)) lead_lines = 24;
    if (!$value$plusargs("take_line=%d", take_line)) take_line = 5;
    if (!$value$plusargs("ctrl_lead=%d", ctrl_lead)) ctrl_lead = 20;

    // Old copy, committed with the engine stopped
    u_env.reset_all();
    u_env.set_display(WIDTH, first_height, H_TOTAL, first_v_total, first_lead_lines, LEAD_CYCLES,
                      POSE_WINDOW);
    u_env.u_display.rate_num = 1;
    u_env.u_display.rate_den = 1;
    u_env.set_optics();
    u_env.set_background(BACKGROUND);
    back = u_env.quad(pose_facing(2.2, 0.0, 0.0, 0.0, 0.0, 0.0), 8.0, 8.0, 256, 256, 91);
    panel = u_env.quad(pose_facing(1.5, 6.0, -3.0, -12.0, 10.0, 8.0), 0.9, 0.7, 104, 80, 92,
                       FMT_RGBA8, 1'b1, 1'b0);
    u_env.write_layer(0, back);
    u_env.write_layer(1, panel);
    u_env.commit();
    u_env.u_pose.max_angle = 3.0;
    u_env.u_pose.max_shift = 0.02;

    // The old copy taken at once after its slice 0 boundary, so its frame is
    // skipped, and ENABLE cleared in that frame, so the engine stops at its
    // take point with the old copy active
    first_boundary = first_v_total - first_lead_lines;
    u_env.start(first_boundary + 2);
    skipped = u_env.line_frame + 1;
    if (sb.mode_of(skipped) != MODE_IDLE)
      sb.error($sformatf(
               "ENABLE at line %0d does not skip frame %0d, so the test cannot run",
               sb.display_line,
               skipped
               ));
    u_env.wait_line(0);
    u_env.wait_line(5);
    u_env.enable(1'b0);
    if (first_height != HEIGHT || first_v_total != v_total)
      u_env.u_display.change_mode(WIDTH, HEIGHT, v_total);

    // New copy committed with the engine stopped
    u_env.wait_line(first_height + 1);
    if (sb.running) sb.error("the engine runs after the take point with ENABLE low");
    u_env.width  = WIDTH;
    u_env.height = HEIGHT;
    u_env.u_apb.write(REG_DISPLAY_SIZE, {4'h0, 12'(HEIGHT), 4'h0, 12'(WIDTH)});
    u_env.u_apb.write(REG_V_TOTAL, 32'(v_total));
    u_env.u_apb.write(REG_LEAD_LINES, 32'(lead_lines));
    u_env.commit();

    // ENABLE at the end of the take line, so that the copy completes in the
    // next line, the one before the old copy's window
    u_env.wait_line(0);
    u_env.wait_line(take_line);
    take_strobe = sb.cycle + H_TOTAL;
    while (sb.cycle < take_strobe - ctrl_lead) @(negedge u_env.clk);
    ready_cycles.delete();
    recording   = 1'b1;
    write_start = sb.cycle;
    u_env.enable(1'b1);
    watch_take(take_strobe, write_start);
    produced = sb.display_frame + 1;
    $display(
        "FIGURE old copy %0d x %0d, V_TOTAL %0d, LEAD_LINES %0d, its next boundary at line %0d; new copy %0d x %0d, V_TOTAL %0d, LEAD_LINES %0d, boundary at line %0d",
        WIDTH, first_height, first_v_total, first_lead_lines, next_boundary_line(
        take_line, first_height, first_v_total, first_lead_lines), WIDTH, HEIGHT, v_total,
        lead_lines, next_boundary_line(take_line, HEIGHT, v_total, lead_lines));
    if (sb.mode_of(produced) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d after the take is not expected to be produced", produced));

    // The frame from the next line 0, then stopped
    u_env.wait_line(0);
    recording = 1'b0;
    u_env.stop();

    check_window(produced);
    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE eye %0d: %0d underflow cycles, %0d background slots", e,
               sb.underflow_cycles[e], sb.background_slots[e]);
      if (sb.underflow_cycles[e] != 0 || sb.background_slots[e] != 0)
        sb.error($sformatf("eye %0d filled slots with the background in a light scene", e));
    end
    u_env.expect_counter(COUNT_LATE_POSES, 0, 0);
    u_env.check_counters();
    sb.check_accuracy(2 * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
