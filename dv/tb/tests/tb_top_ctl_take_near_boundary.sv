// =============================================================================
// tb_top_ctl_take_near_boundary.sv : running takes ending at slice 0's boundary
// =============================================================================

module tb_top_ctl_take_near_boundary #(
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
      .TEST_NAME      ("ctl_take_near_boundary"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  // Slice 0's boundary falls LEAD_CYCLES after the line that follows the take
  // point, so every running take raises TIMING_ERROR. The long lead lets
  // slice 0 start late and still reach its first slot in time. With the APB
  // clock at 3.4 core cycles the take's copy completes about 134 cycles after
  // the take point, so a LEAD_CYCLES of 36 starts the frame in the cycle
  // before the boundary.
  localparam int WIDTH = 64;
  localparam int HEIGHT = 32;
  localparam int H_TOTAL = 100;
  localparam int POSE_WINDOW = 11;
  // ENABLE at line 2 leaves the immediate take time to arm the next frame
  localparam int FIRST_LINE = 0;

  task automatic build_light_scene();
    tb_layer_t back;
    tb_layer_t panel;
    back  = u_env.quad(pose_facing(3.0, 0.0, 0.0, 0.0, 0.0, 0.0), 12.0, 12.0, 256, 256, 81);
    panel = u_env.quad(pose_facing(2.0, 4.0, 2.0, 15.0, -10.0, 5.0), 1.2, 0.9, 120, 90, 82);
    u_env.write_layer(0, back);
    u_env.write_layer(MAX_LAYERS - 1, panel);
  endtask

  initial begin
    int lead_lines;
    int lead_cycles;
    int running_takes;
    int v_total;
    int frame;

    if (!$value$plusargs("lead_lines=%d", lead_lines)) lead_lines = 30;
    if (!$value$plusargs("lead_cycles=%d", lead_cycles)) lead_cycles = 36;
    if (!$value$plusargs("running_takes=%d", running_takes)) running_takes = 2;
    v_total = HEIGHT + lead_lines + 1;

    u_env.reset_all();
    u_env.set_display(WIDTH, HEIGHT, H_TOTAL, v_total, lead_lines, lead_cycles, POSE_WINDOW);
    u_env.u_display.rate_num = 1;
    u_env.u_display.rate_den = 1;
    u_env.set_optics();
    u_env.set_background(30'h0201_4C21);
    build_light_scene();
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    $display(
        "FIGURE V_TOTAL %0d, LEAD_LINES %0d, LEAD_CYCLES %0d, slice 0's boundary %0d cycles after the take point",
        v_total, lead_lines, lead_cycles, (v_total - lead_lines - HEIGHT) * H_TOTAL + lead_cycles);

    // One frame from the immediate take, then one from each running take
    u_env.start(FIRST_LINE);
    u_env.wait_line(0);
    frame = u_env.line_frame;
    for (int k = 0; k <= running_takes; k++) begin
      if (sb.mode_of(frame + k) != MODE_PRODUCED)
        sb.error($sformatf("frame %0d is not produced", frame + k));
      if (k < running_takes) u_env.wait_line(0);
    end
    u_env.stop();

    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE eye %0d: %0d underflow cycles, %0d background slots", e,
               sb.underflow_cycles[e], sb.background_slots[e]);
      if (sb.underflow_cycles[e] != 0 || sb.background_slots[e] != 0)
        sb.error($sformatf("eye %0d filled slots with the background after a late take", e));
    end

    // Slice 0's setup waits for the take's work, which LATE_SLICES may count
    u_env.check_counters(0, running_takes, running_takes);
    sb.check_accuracy(2 * longint'(running_takes + 1) * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
