// =============================================================================
// tb_top_cylinders_beside_stack.sv : cylinders beside a stack of four quads
// =============================================================================

module tb_top_cylinders_beside_stack #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  localparam int STACK = 4;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("cylinders_beside_stack"),
      .WATCHDOG_CYCLES(500_000)
  ) u_env ();

  longint image_samples[EYES][LANES_PER_EYE][LAYER_LIMIT];

  for (genvar e = 0; e < EYES; e++) begin : g_image_eye
    for (genvar l = 0; l < LANES_PER_EYE; l++) begin : g_image_lane
      tb_geom_image_check #(
          .EYE(e)
      ) u_check (
          .clk          (u_env.clk),
          .rst_n        (u_env.rst_n),
          .valid        (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid),
          .tag          (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag),
          .sample       (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.sample),
          .layer_samples(image_samples[e][l])
      );
    end
  end

  function automatic longint samples_of(input int layer);
    longint total;
    total = 0;
    for (int e = 0; e < EYES; e++) begin
      for (int l = 0; l < LANES_PER_EYE; l++) total += image_samples[e][l][layer];
    end
    return total;
  endfunction

  // Four translucent quads over the upper left of the view. Above them in
  // priority are a drum low on the right, seen from 2.5 m with its opening
  // turned to the side, and a wall around the viewer whose arc runs from
  // about 15 degrees right of ahead to behind. A cylinder listed where it
  // cannot be seen would push the lowest quad out of the stacked cells.
  initial begin
    tb_layer_t layer;
    tb_pose_t  pose;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0300_8040);
    for (int k = 0; k < STACK; k++) begin
      layer = u_env.quad(
          pose_facing(
              2.0 + 0.1 * k, -14.0 + k, 12.0 - 0.5 * k, 5.0 * k, -4.0 * k, 3.0 * k
          ),
          0.8,
          0.7,
          96 + 16 * k,
          80 + 8 * k,
          401 + k,
          k % 3,
          1'b1,
          k == 2
      );
      u_env.write_layer(k, layer);
    end
    pose = quat_mul(
        pose_axis_angle(
            0.0, 1.0, 0.0, 1.3, 0.85, -0.62, -2.3
        ),
        pose_axis_angle(
            1.0, 0.0, 0.0, 0.2, 0.0, 0.0, 0.0)
    );
    layer = u_env.cylinder(pose, 0.3, 4.0, 2.0, 256, 96, 405, FMT_RGBA8_SRGB, 1'b1);
    u_env.write_layer(STACK, layer);
    pose  = pose_axis_angle(0.0, 1.0, 0.0, -75.0 * PI / 180.0, 0.1, 0.05, 0.1);
    layer = u_env.cylinder(pose, 2.0, 2.2, 2.75, 512, 128, 406, FMT_RGB10A2, 1'b1);
    u_env.write_layer(STACK + 1, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();

    // The model's drop count must be exact here, and zero
    $display("FIGURE drops expected left %0d to %0d, right %0d to %0d", sb.expect_drops_low[0],
             sb.expect_drops_high[0], sb.expect_drops_low[1], sb.expect_drops_high[1]);
    for (int e = 0; e < EYES; e++) begin
      if (sb.expect_drops_low[e] != 0 || sb.expect_drops_high[e] != 0)
        sb.error($sformatf(
                 "eye %0d: the model predicts %0d to %0d drops, expected exactly none",
                 e,
                 sb.expect_drops_low[e],
                 sb.expect_drops_high[e]
                 ));
    end
    for (int n = 0; n <= STACK + 1; n++) begin
      $display("FIGURE layer %0d lane samples %0d", n, samples_of(n));
      if (samples_of(n) == 0) sb.error($sformatf("layer %0d was never sampled", n));
    end
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
