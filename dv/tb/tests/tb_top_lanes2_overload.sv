// =============================================================================
// tb_top_lanes2_overload.sv : eight layers on two lanes, row pairs skipped
// =============================================================================

module tb_top_lanes2_overload #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 2,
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
      .TEST_NAME      ("lanes2_overload"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  localparam int BAND_LAYERS = 8;
  localparam int SLICES = 8;

  // Cycles between a lane's last sample of a slice and the release of its
  // transform bank that the prediction leaves open either way
  localparam int BANK_MARGIN = 400;

  // ---------------------------------------------------------------------------
  // Lane activity per frame, eye and slice
  // ---------------------------------------------------------------------------
  // The slice setup waits for the bank of slice k - 2, which is free once both
  // eyes are done with that slice. The last lane sample of a slice stands for
  // that moment, and row pairs that were skipped leave no sample.
  bit     parity_known = 1'b0;
  logic   first_parity;
  longint last_sample         [2][EYES][SLICES];

  function automatic void note(input int eye, input slv_pixel_tag_t tag);
    int frame;
    if (!parity_known) begin
      parity_known = 1'b1;
      first_parity = tag.frame;
    end
    frame = (tag.frame == first_parity) ? 0 : 1;
    last_sample[frame][eye][int'(tag.row)/32] = sb.cycle;
  endfunction

  always @(posedge u_env.clk) begin
    if (u_env.rst_n) begin
      if (u_env.g_probe_eye[0].g_probe_lane[0].u_probe.valid === 1'b1)
        note(0, u_env.g_probe_eye[0].g_probe_lane[0].u_probe.tag);
      if (u_env.g_probe_eye[0].g_probe_lane[1].u_probe.valid === 1'b1)
        note(0, u_env.g_probe_eye[0].g_probe_lane[1].u_probe.tag);
      if (u_env.g_probe_eye[1].g_probe_lane[0].u_probe.valid === 1'b1)
        note(1, u_env.g_probe_eye[1].g_probe_lane[0].u_probe.tag);
      if (u_env.g_probe_eye[1].g_probe_lane[1].u_probe.valid === 1'b1)
        note(1, u_env.g_probe_eye[1].g_probe_lane[1].u_probe.tag);
    end
  end

  // Late slices of the two produced frames, as a range
  task automatic predict_late(input int first_frame, output int certain, output int possible);
    longint boundary;
    longint done;
    int     frame;
    certain  = 0;
    possible = 0;
    for (int f = 0; f < 2; f++) begin
      for (int k = 0; k < SLICES; k++) begin
        if (f == 0 && k < 2) continue;
        frame = (k < 2) ? f - 1 : f;
        done  = 0;
        for (int e = 0; e < EYES; e++) begin
          if (last_sample[frame][e][(k+SLICES-2)%SLICES] > done)
            done = last_sample[frame][e][(k+SLICES-2)%SLICES];
        end
        boundary = sb.slice_boundary[longint'(first_frame+f)*64+k];
        if (done > boundary + BANK_MARGIN) certain++;
        else if (done > boundary - BANK_MARGIN) possible++;
      end
    end
    $display("FIGURE late slices predicted: %0d, and %0d within %0d cycles of their boundary",
             certain, possible, BANK_MARGIN);
  endtask

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // Eight translucent panels wider than the view, stacked in depth across a
  // band of rows. Every cell of the band keeps four layers, two passes on two
  // lanes, so the band is produced at half rate and the engine falls behind.
  // An opaque backdrop behind them fills the whole view, so that no expected
  // pixel equals the background and every filled slot can be told apart.
  initial begin
    tb_layer_t layer;
    int        overloaded;
    int        filled     [EYES];
    int        certain;
    int        possible;

    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0080_4020);
    u_env.write_layer(0, u_env.quad(
                      pose_facing(3.5, 0.0, 0.0, 0.0, 0.0, 0.0), 16.0, 16.0, 64, 64, 199));
    for (int k = 0; k < BAND_LAYERS; k++) begin
      layer = u_env.quad(
          pose_facing(
              1.9 + 0.08 * k, 0.0, 0.5 * k - 2.0, 0.0, 0.0, 0.0
          ),
          5.2,
          1.1,
          128,
          32,
          200 + k,
          k % 3,
          1'b1,
          k == 2
      );
      u_env.write_layer(2 * k + 1, layer);
    end
    u_env.commit();
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);
    overloaded = u_env.line_frame;

    // The backdrop and one panel from the next frame on, which fit the lanes
    u_env.wait_line(100);
    for (int k = 1; k < BAND_LAYERS; k++) u_env.disable_layer(2 * k + 1);
    u_env.commit();
    u_env.wait_frames(1);
    for (int e = 0; e < EYES; e++) begin
      filled[e] = sb.underflow_cycles[e] + sb.background_slots[e];
      $display("FIGURE eye %0d: %0d slots of the overloaded frame filled with the background", e,
               filled[e]);
      if (filled[e] < 2 * u_env.width)
        sb.error($sformatf("eye %0d: only %0d slots filled, no row pair was skipped", e, filled[e]
                 ));
    end
    u_env.stop();

    // The frame after it is clean
    for (int e = 0; e < EYES; e++) begin
      if (sb.underflow_cycles[e] + sb.background_slots[e] != filled[e])
        sb.error($sformatf(
                 "eye %0d: %0d slots filled in the frame after the overload",
                 e,
                 sb.underflow_cycles[e] + sb.background_slots[e] - filled[e]
                 ));
    end
    predict_late(overloaded, certain, possible);
    u_env.check_counters(certain, certain + possible);
    sb.check_accuracy(3 * 256 * 256);
    u_env.finish();
  end

endmodule
