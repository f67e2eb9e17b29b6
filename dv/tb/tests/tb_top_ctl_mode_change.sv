// =============================================================================
// tb_top_ctl_mode_change.sv : display mode changed with the engine stopped
// =============================================================================

module tb_top_ctl_mode_change #(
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
      .TEST_NAME      ("ctl_mode_change"),
      .WATCHDOG_CYCLES(1_000_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  // Lines of 118 core cycles with one slot a cycle. Both modes keep V_TOTAL,
  // and its blanking covers the take at either height. The lead of 4,635
  // cycles covers a first row pair that misses on all its lines.
  localparam int H_TOTAL = 118;
  localparam int V_TOTAL = 132;
  localparam int LEAD_LINES = 40;
  localparam int LEAD_CYCLES = 85;
  localparam int POSE_WINDOW = 300;
  localparam int FIRST_LINE = 40;
  localparam int STOP_LINE = 10;
  localparam logic [29:0] BACKGROUND = 30'h0312_0A40;

  // ---------------------------------------------------------------------------
  // Underflow events
  // ---------------------------------------------------------------------------
  task automatic check_underflow_events();
    logic [31:0] status;
    u_env.u_apb.read(REG_IRQ_STATUS, status);
    $display("FIGURE IRQ_STATUS 0x%03h, UNDERFLOW_LEFT %0d, UNDERFLOW_RIGHT %0d", status,
             status[IRQ_UNDERFLOW_LEFT], status[IRQ_UNDERFLOW_RIGHT]);
    if (status[IRQ_UNDERFLOW_LEFT] || status[IRQ_UNDERFLOW_RIGHT])
      sb.error("UNDERFLOW raised in a light scene across the mode change");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int first_width;
    int first_height;
    int new_width;
    int new_height;
    int enable_line;
    int frame;

    if (!$value$plusargs("first_width=%d", first_width)) first_width = 64;
    if (!$value$plusargs("first_height=%d", first_height)) first_height = 64;
    if (!$value$plusargs("width=%d", new_width)) new_width = 96;
    if (!$value$plusargs("height=%d", new_height)) new_height = 32;
    if (!$value$plusargs("enable_line=%d", enable_line)) enable_line = 34;

    // First mode, running
    u_env.reset_all();
    u_env.set_display(first_width, first_height, H_TOTAL, V_TOTAL, LEAD_LINES, LEAD_CYCLES,
                      POSE_WINDOW);
    u_env.u_display.rate_num = 1;
    u_env.u_display.rate_den = 1;
    u_env.set_optics();
    u_env.set_background(BACKGROUND);
    u_env.write_light_scene();
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start(FIRST_LINE);
    u_env.wait_line(0);
    frame = u_env.line_frame;
    if (sb.mode_of(frame) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d after the first take is not produced", frame));

    // ENABLE cleared before the take point, so the next frame is not produced
    // and the display changes mode at its line 0
    u_env.wait_line(STOP_LINE);
    u_env.enable(1'b0);
    u_env.u_display.change_mode(new_width, new_height, V_TOTAL);
    u_env.wait_line(0);
    if (sb.mode_of(frame + 1) != MODE_IDLE)
      sb.error($sformatf("frame %0d after ENABLE fell is produced", frame + 1));

    // New mode committed while stopped, ENABLE raised in its blanking
    u_env.width  = new_width;
    u_env.height = new_height;
    u_env.set_grids(50.0, 0.15, 40'h4000);
    u_env.u_apb.write(REG_DISPLAY_SIZE, {4'h0, 12'(new_height), 4'h0, 12'(new_width)});
    u_env.commit();
    u_env.wait_line(enable_line);
    u_env.enable(1'b1);
    $display("FIGURE %0d x %0d to %0d x %0d, ENABLE raised at line %0d of frame %0d", first_width,
             first_height, new_width, new_height, enable_line, sb.display_frame);

    // Two frames in the new mode, the first of them from slot (0, 0)
    u_env.wait_line(0);
    if (sb.mode_of(frame + 2) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d in the new mode is not produced", frame + 2));
    u_env.wait_frames(1);
    u_env.stop();
    sb.report_filled();
    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE eye %0d: %0d underflow cycles, %0d background slots", e,
               sb.underflow_cycles[e], sb.background_slots[e]);
      if (sb.underflow_cycles[e] != 0 || sb.background_slots[e] != 0)
        sb.error($sformatf("eye %0d filled slots with the background in a light scene", e));
    end
    check_underflow_events();
    u_env.check_counters();
    sb.check_accuracy(
        2 * longint'(first_width) * first_height + 4 * longint'(new_width) * new_height);
    u_env.finish();
  end

endmodule
