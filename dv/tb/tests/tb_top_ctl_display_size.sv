// =============================================================================
// tb_top_ctl_display_size.sv : new display size taken while stopped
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

  // Slots filled with the background, per produced frame and eye
  function automatic void report_filled();
    longint key;
    if (!sb.frame_filled.first(key)) return;
    do
    $display(
        "FIGURE frame %0d eye %0d: %0d slots filled, the first at (%0d, %0d)",
        key / 2,
        key % 2,
        sb.frame_filled[key],
        sb.first_filled[key] % 4096,
        sb.first_filled[key] / 4096
    );
    while (sb.frame_filled.next(
        key
    ));
  endfunction

  initial begin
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
    report_filled();
    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE eye %0d: %0d underflow cycles, %0d background slots", e,
               sb.underflow_cycles[e], sb.background_slots[e]);
      if (sb.underflow_cycles[e] != 0 || sb.background_slots[e] != 0)
        sb.error($sformatf("eye %0d underflowed in a light scene after the immediate take", e));
    end
    u_env.check_counters();
    sb.check_accuracy(2 * longint'(new_width) * new_height);
    u_env.finish();
  end

endmodule
