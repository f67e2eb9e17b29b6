// =============================================================================
// tb_top_ctl_display_size.sv : new display size taken stopped or running
// =============================================================================

module tb_top_ctl_display_size #(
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
      .TEST_NAME      ("ctl_display_size"),
      .WATCHDOG_CYCLES(1_000_000)
  ) u_env ();

  localparam int V_TOTAL = 276;

  // ---------------------------------------------------------------------------
  // Take at the take point of a running engine
  // ---------------------------------------------------------------------------
  // Lines of 126 core cycles with one slot a cycle, so that a frame lasts
  // little more than 13,000 cycles
  localparam int RUN_H_TOTAL = 126;
  localparam int RUN_LEAD_LINES = 16;
  localparam int RUN_LEAD_CYCLES = 85;
  localparam int RUN_POSE_WINDOW = 1262;
  localparam int RUN_FIRST_LINE = 40;

  // The new size, grids and V_TOTAL are committed at line 2 of a produced
  // frame, so its take point at line H copies them. The display keeps the
  // old timing until its next line 0 and shows the new one from there.
  task automatic take_while_running();
    int first_width;
    int first_height;
    int first_total;
    int new_width;
    int new_height;
    int new_total;
    int frame;

    if (!$value$plusargs("first_width=%d", first_width)) first_width = 64;
    if (!$value$plusargs("first_height=%d", first_height)) first_height = 32;
    if (!$value$plusargs("first_v_total=%d", first_total)) first_total = 107;
    if (!$value$plusargs("width=%d", new_width)) new_width = 64;
    if (!$value$plusargs("height=%d", new_height)) new_height = 64;
    if (!$value$plusargs("v_total=%d", new_total)) new_total = first_total;

    u_env.reset_all();
    u_env.set_display(first_width, first_height, RUN_H_TOTAL, first_total, RUN_LEAD_LINES,
                      RUN_LEAD_CYCLES, RUN_POSE_WINDOW);
    u_env.u_display.rate_num = 1;
    u_env.u_display.rate_den = 1;
    u_env.set_optics();
    u_env.set_background(30'h0312_0A40);
    u_env.write_light_scene();
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start(RUN_FIRST_LINE);
    u_env.wait_line(0);
    frame = u_env.line_frame;
    if (sb.mode_of(frame) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d after the first take is not produced", frame));

    u_env.wait_line(2);
    u_env.width  = new_width;
    u_env.height = new_height;
    u_env.set_grids(50.0, 0.15, 40'h4000);
    u_env.u_apb.write(REG_DISPLAY_SIZE, {4'h0, 12'(new_height), 4'h0, 12'(new_width)});
    u_env.u_apb.write(REG_V_TOTAL, 32'(new_total));
    u_env.commit();
    $display("FIGURE %0d x %0d, V_TOTAL %0d committed at line %0d of frame %0d, taken at line %0d",
             new_width, new_height, new_total, sb.display_line, frame, first_height);
    if (sb.display_frame != frame || sb.display_line >= first_height)
      sb.error("the commit ended after the take point of the frame in production");

    u_env.wait_line(0);
    u_env.u_display.h_active = new_width;
    u_env.u_display.v_active = new_height;
    u_env.u_display.v_total  = new_total;
    if (sb.mode_of(frame + 1) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d at the new size is not produced", frame + 1));

    // Two frames at the new size, every slot carrying its own pixel
    u_env.wait_frames(1);
    u_env.stop();
    sb.report_filled();
    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE eye %0d: %0d underflow cycles, %0d background slots", e,
               sb.underflow_cycles[e], sb.background_slots[e]);
      if (sb.underflow_cycles[e] != 0 || sb.background_slots[e] != 0)
        sb.error($sformatf("eye %0d filled slots with the background in a light scene", e));
    end
    u_env.check_counters();
    sb.check_accuracy(
        2 * longint'(first_width) * first_height + 4 * longint'(new_width) * new_height);
    u_env.finish();
  endtask

  // ---------------------------------------------------------------------------
  // Take while stopped
  // ---------------------------------------------------------------------------
  task automatic take_while_stopped();
    tb_layer_t panel;
    int        new_width;
    int        new_height;
    int        enable_line;
    int        frame;

    if (!$value$plusargs("width=%d", new_width)) new_width = 192;
    if (!$value$plusargs("height=%d", new_height)) new_height = 160;
    if (!$value$plusargs("enable_line=%d", enable_line)) enable_line = V_TOTAL - 8;

    u_env.reset_all();
    u_env.set_display(256, 256, 288, V_TOTAL);
    u_env.set_optics();
    u_env.set_background(30'h0155_2233);
    panel = u_env.quad(pose_facing(2.2, 3.0, -2.0, 10.0, -15.0, 5.0), 1.4, 1.0, 140, 100, 60);
    u_env.write_layer(MAX_LAYERS - 1, panel);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);

    // Stopped after the frame in production, then the new size and grids
    // committed, with ENABLE raised at the given line of a stopped frame
    u_env.wait_line(100);
    u_env.enable(1'b0);
    u_env.wait_frames(2);
    u_env.width  = new_width;
    u_env.height = new_height;
    u_env.set_grids(50.0, 0.15, 40'h4000);
    u_env.u_apb.write(REG_DISPLAY_SIZE, {4'h0, 12'(new_height), 4'h0, 12'(new_width)});
    u_env.commit();
    u_env.wait_line(enable_line);
    u_env.u_display.h_active = new_width;
    u_env.u_display.v_active = new_height;
    u_env.enable(1'b1);
    frame = sb.display_frame;
    $display("FIGURE ENABLE raised at line %0d of frame %0d for %0d x %0d", enable_line, frame,
             new_width, new_height);

    // The first frame produced at the new size, with nothing filled
    u_env.wait_frames(3);
    u_env.stop();
    sb.report_filled();
    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE eye %0d: %0d underflow cycles, %0d background slots", e,
               sb.underflow_cycles[e], sb.background_slots[e]);
      if (sb.underflow_cycles[e] != 0 || sb.background_slots[e] != 0)
        sb.error($sformatf("eye %0d underflowed in a light scene after the immediate take", e));
    end
    u_env.check_counters();
    sb.check_accuracy(2 * longint'(new_width) * new_height);
    u_env.finish();
  endtask

  initial begin
    if ($test$plusargs("running")) take_while_running();
    else take_while_stopped();
  end

endmodule
