// =============================================================================
// tb_top_ctl_skip_pose_window.sv : no pose window in a skipped frame
// =============================================================================

module tb_top_ctl_skip_pose_window #(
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
      .TEST_NAME      ("ctl_skip_pose_window"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  localparam int WIDTH = 128;
  localparam int HEIGHT = 128;
  localparam int SLICES = HEIGHT / 32;
  localparam int H_TOTAL = 160;
  localparam int V_TOTAL = 156;
  localparam int LEAD_LINES = 13;

  // Handshakes at the pose port
  longint handshake_cycle[$];
  int     handshake_frame[$];
  int     handshake_line [$];

  always @(posedge u_env.clk) begin
    if (u_env.rst_n === 1'b1 && u_env.pose_valid === 1'b1 && u_env.pose_ready === 1'b1) begin
      handshake_cycle.push_back(sb.cycle);
      handshake_frame.push_back(sb.display_frame);
      handshake_line.push_back(sb.display_line);
    end
  end

  // Every handshake must fall in the window of a slice of the produced frame,
  // and the last one of each window in its last cycle
  task automatic check_handshakes(input int produced, input int skipped, input int window,
                                  input int lead_cycles);
    int     slack;
    int     in_window  [SLICES];
    int     in_skipped;
    int     outside;
    longint key;
    longint boundary;
    bit     placed;
    slack = (lead_cycles >= window) ? 0 :
        1 + (window - lead_cycles + sb.line_cycles - 1) / sb.line_cycles;
    foreach (in_window[s]) in_window[s] = 0;
    in_skipped = 0;
    outside = 0;

    foreach (handshake_cycle[h]) begin
      placed = 1'b0;
      for (int s = 0; s < SLICES && !placed; s++) begin
        key = longint'(produced) * 64 + s;
        if (!sb.slice_boundary.exists(key)) continue;
        boundary = sb.slice_boundary[key];
        if (handshake_cycle[h] >= boundary - window - slack && handshake_cycle[h] < boundary) begin
          in_window[s]++;
          placed = 1'b1;
        end
      end
      if (placed) continue;
      outside++;
      if (handshake_frame[h] == skipped) in_skipped++;
      if (outside <= 4)
        sb.error($sformatf(
                 "pose handed over at cycle %0d, line %0d of frame %0d, outside every window of frame %0d",
                 handshake_cycle[h],
                 handshake_line[h],
                 handshake_frame[h],
                 produced
                 ));
    end
    $display(
        "FIGURE handshakes %0d in all, %0d outside the produced frame's windows, %0d of them in the skipped frame %0d",
        handshake_cycle.size(), outside, in_skipped, skipped);

    // Newest pose of each slice, taken in the window's last cycle
    for (int s = 0; s < SLICES; s++) begin
      key = longint'(produced) * 64 + s;
      if (!sb.slice_boundary.exists(key)) begin
        sb.error($sformatf("no boundary of frame %0d slice %0d was seen", produced, s));
        continue;
      end
      boundary = sb.slice_boundary[key];
      $display(
          "FIGURE frame %0d slice %0d: boundary at %0d, %0d handshakes in its window, the last at %0d",
          produced, s, boundary, in_window[s], sb.slice_handshake[key]);
      if (sb.slice_handshake[key] != boundary - 1)
        sb.error($sformatf(
                 "frame %0d slice %0d: newest pose handed over at %0d, expected %0d, the cycle before its boundary",
                 produced,
                 s,
                 sb.slice_handshake[key],
                 boundary - 1
                 ));
      if (in_window[s] < window)
        sb.error($sformatf(
                 "frame %0d slice %0d: %0d handshakes in its window, expected at least %0d",
                 produced,
                 s,
                 in_window[s],
                 window
                 ));
    end
  endtask

  // Past the latest first cycle of slice 0's window that the scoreboard
  // allows for, so that a take there must skip the next frame, or the given
  // number of cycles earlier
  task automatic wait_past_opening(input int early_cycles);
    slv_tb_cfg cfg;
    longint    opening;
    int        spread;
    cfg = new();
    cfg.decode(sb.committed, MAX_LAYERS);
    forever begin
      @(negedge u_env.clk);
      if (sb.window_opening(
              cfg, opening, spread
          ) && sb.cycle >= opening + spread + 4 - early_cycles)
        break;
    end
    $display("FIGURE slice 0's window expected to open at %0d within %0d cycles, ENABLE from %0d",
             opening, spread, sb.cycle);
  endtask

  initial begin
    tb_layer_t wall;
    tb_layer_t panel;
    int        lead_cycles;
    int        pose_window;
    int        enable_line;
    int        skipped;
    int        produced;
    bit        take_in_window;
    int        early_cycles;
    int        first_window;
    bit        first_take;
    longint    boundary;

    if (!$value$plusargs("lead_cycles=%d", lead_cycles)) lead_cycles = 600;
    if (!$value$plusargs("pose_window=%d", pose_window)) pose_window = 500;
    if (!$value$plusargs("enable_line=%d", enable_line)) enable_line = V_TOTAL - 8;
    take_in_window = $test$plusargs("take_in_window");
    if (!$value$plusargs("take_before_window=%d", early_cycles)) early_cycles = 0;
    if (!$value$plusargs("first_pose_window=%d", first_window)) first_window = pose_window;

    // Engine stopped, new size, grids and layers committed
    u_env.reset_all();
    u_env.set_display(WIDTH, HEIGHT, H_TOTAL, V_TOTAL, LEAD_LINES, lead_cycles, first_window);
    u_env.set_grids(50.0, 0.15, 40'h4000);
    u_env.write_position(REG_EYE_POSITION_LEFT, -0.032, 0.0, 0.0);
    u_env.write_position(REG_EYE_POSITION_RIGHT, 0.032, 0.0, 0.0);
    u_env.set_background(30'h0206_1830);
    wall = u_env.quad(pose_facing(2.0, 0.0, 0.0, 0.0, 0.0, 0.0), 6.0, 6.0, 256, 256, 31);
    panel = u_env.quad(
        pose_facing(
            1.6, 8.0, 5.0, 20.0, -15.0, 10.0
        ),
        1.2,
        0.9,
        120,
        96,
        32,
        FMT_RGB10A2,
        1'b1,
        1'b1
    );
    u_env.write_layer(0, wall);
    u_env.write_layer(1, panel);
    u_env.commit();

    // A new pose on offer in every cycle from the display's start
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
    u_env.u_pose.every_cycle = 1'b1;
    // The first take after reset may be the one inside the window. The
    // display then starts in blanking, because the stream frames it at the
    // reset size until that take.
    first_take = take_in_window && $test$plusargs("first_take");
    u_env.u_display.start(first_take ? HEIGHT : V_TOTAL - 16);

    // ENABLE after slice 0's boundary, so the next frame is skipped
    if (!first_take) begin
      u_env.wait_line(enable_line);
      u_env.enable(1'b1);
    end

    // Or one frame produced from that take, the engine stopped at the next
    // take point, and ENABLE again inside a window longer than the take's
    // work. The first take gives the stream the display's size, and the core
    // has measured its lines by then.
    if (take_in_window && !first_take) begin
      u_env.wait_line(0);
      u_env.enable(1'b0);
      u_env.wait_line(0);

      // The next take may place the window elsewhere than the active copy
      if (first_window != pose_window) begin
        u_env.u_apb.write(REG_POSE_WINDOW, 32'(pose_window));
        u_env.u_pose.window_cycles = pose_window;
        u_env.commit();
      end
      wait_past_opening(early_cycles);
      handshake_cycle.delete();
      handshake_frame.delete();
      handshake_line.delete();
      u_env.enable(1'b1);
    end else if (first_take) begin
      wait_past_opening(early_cycles);
      u_env.enable(1'b1);
    end
    skipped  = sb.display_frame + 1;
    produced = sb.display_frame + 2;
    $display("FIGURE ENABLE raised at line %0d of frame %0d, slice 0's boundary at line %0d",
             sb.display_line, sb.display_frame, V_TOTAL - LEAD_LINES);
    // A take within the take's work time before the window leaves the frame
    // to the window, and the frame is then either produced or skipped
    if (early_cycles > 0) begin
      if (sb.mode_of(skipped) != MODE_EITHER)
        sb.error($sformatf(
                 "ENABLE %0d cycles before the window leaves frame %0d no choice, so the test cannot run",
                 early_cycles,
                 skipped
                 ));
      u_env.wait_line(0);
      if (sb.mode_of(skipped) == MODE_PRODUCED) begin
        produced = skipped;
        skipped  = -1;
      end else begin
        u_env.wait_frames(1);
      end
      $display("FIGURE frame %0d produced, frame %0d skipped", produced, skipped);
    end else begin
      if (sb.mode_of(skipped) != MODE_IDLE)
        sb.error($sformatf(
                 "ENABLE at line %0d does not skip frame %0d, so the test cannot run",
                 sb.display_line,
                 skipped
                 ));
      u_env.wait_frames(2);
    end

    // One produced frame, then stopped
    u_env.stop();
    u_env.u_pose.every_cycle = 1'b0;

    // The take's work must end inside the skipped frame's slice 0 window
    if (take_in_window && early_cycles == 0) begin
      boundary = sb.slice_boundary.exists(longint'(skipped) * 64) ?
          sb.slice_boundary[longint'(skipped)*64] : -1;
      $display("FIGURE take at %0d, work done by %0d, slice 0's boundary at %0d", sb.take_cycle,
               sb.take_cycle + TAKE_CROSSING + T_TAKE, boundary);
      if (boundary < sb.take_cycle + TAKE_CROSSING + T_TAKE)
        sb.error($sformatf(
                 "the take at %0d may end its work after slice 0's boundary at %0d, so the test cannot run",
                 sb.take_cycle,
                 boundary
                 ));
    end

    check_handshakes(produced, skipped, pose_window, lead_cycles);
    $display("FIGURE poses handed over in frames not produced %0d", sb.stray_handshakes);
    u_env.expect_counter(COUNT_LATE_POSES, 0, 0);
    u_env.check_counters();
    sb.check_accuracy(2 * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
