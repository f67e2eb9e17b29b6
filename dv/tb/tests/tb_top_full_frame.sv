// =============================================================================
// tb_top_full_frame.sv : one 1920 x 1920 frame per eye
// =============================================================================

module tb_top_full_frame #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  // Display of the design point
  localparam int WIDTH = 1920;
  localparam int HEIGHT = 1920;
  localparam int V_TOTAL = 1950;

  // Pose handshake to the first pixel slot of its slice
  localparam int POSE_BOUND = 5000;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("full_frame"),
      .WATCHDOG_CYCLES(6_000_000)
  ) u_env ();

  tb_full_frame_scene #(.MAX_LAYERS(MAX_LAYERS)) u_scene ();

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // Every fifth slice prints where the long run is
  always @(posedge u_env.clk) begin
    if (u_env.disp_line_start === 1'b1 && int'(u_env.disp_line_index) % 160 == 0 &&
        int'(u_env.disp_line_index) < HEIGHT) begin
      $display("PROGRESS frame %0d row %0d: cycle %0d, %0d pixels checked, underflow cycles %0d",
               u_env.line_frame, u_env.disp_line_index, sb.cycle, sb.pixels_checked,
               sb.underflow_cycles[0] + sb.underflow_cycles[1]);
      $fflush();
    end
  end

  // The scoreboard keeps a frame's row pairs until the frame ends, which at
  // full size outgrows the machine's memory. Each row pair is released once
  // the display has passed it, and a late lane sample rebuilds it.
  always @(posedge u_env.clk) begin
    longint key;
    if (u_env.disp_line_start === 1'b1 && int'(u_env.disp_line_index) >= 4 &&
        int'(u_env.disp_line_index) <= HEIGHT + 2 && u_env.disp_line_index[0] == 1'b0) begin
      for (int e = 0; e < EYES; e++) begin
        key = (longint'(u_env.line_frame) * 2 + e) * 4096 + int'(u_env.disp_line_index) - 4;
        if (sb.rowpair.exists(key)) sb.rowpair.delete(key);
      end
    end
  end

  // Underflow cycles, each at the slot on the display when the count moves
  int underflow_seen[EYES] = '{0, 0};

  always @(posedge u_env.clk) begin
    for (int e = 0; e < EYES; e++) begin
      if (sb.underflow_cycles[e] != underflow_seen[e]) begin
        underflow_seen[e] = sb.underflow_cycles[e];
        if (underflow_seen[e] <= 20)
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

  // ---------------------------------------------------------------------------
  // Scene and run
  // ---------------------------------------------------------------------------
  initial begin
    u_env.reset_all();
    u_scene.set_display(WIDTH, HEIGHT, V_TOTAL);
    u_scene.write_layers();
    u_scene.set_traffic();
    u_env.start(HEIGHT + 20);
    u_env.wait_frames(1);
    u_env.stop();

    // Verdict
    u_env.check_counters();
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0)
      sb.error($sformatf(
               "%0d underflow cycles, target 0", sb.underflow_cycles[0] + sb.underflow_cycles[1]));
    if (sb.background_slots[0] + sb.background_slots[1] != 0)
      sb.error($sformatf(
               "%0d background slots, target 0", sb.background_slots[0] + sb.background_slots[1]));
    for (int e = 0; e < EYES; e++) begin
      $display("FIGURE %s eye: pose to first pixel of its slice at most %0d cycles, bound %0d",
               e == 0 ? "left" : "right", sb.largest_eye_pose_latency[e], POSE_BOUND);
      if (sb.largest_eye_pose_latency[e] == 0)
        sb.error($sformatf(
                 "%s eye: no slice delivered its first pixel in time", e == 0 ? "left" : "right"));
      if (sb.largest_eye_pose_latency[e] > POSE_BOUND)
        sb.error($sformatf(
                 "%s eye: pose to pixel %0d cycles, bound %0d",
                 e == 0 ? "left" : "right",
                 sb.largest_eye_pose_latency[e],
                 POSE_BOUND
                 ));
    end
    sb.check_accuracy(2 * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
