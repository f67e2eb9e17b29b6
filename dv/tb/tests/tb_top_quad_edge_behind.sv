// =============================================================================
// tb_top_quad_edge_behind.sv : quads seen edge-on, behind and across the eye
// =============================================================================

module tb_top_quad_edge_behind #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  // ---------------------------------------------------------------------------
  // Layers
  // ---------------------------------------------------------------------------
  localparam int EDGE_LEFT = 0;
  localparam int EDGE_RIGHT = 1;
  localparam int BEHIND = 2;
  localparam int FLOOR = 3;
  localparam int WALL = 4;
  localparam real EYE_OFFSET = 0.032;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("quad_edge_behind"),
      .WATCHDOG_CYCLES(400_000)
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

  function automatic longint samples_of(input int eye, input int layer);
    longint total;
    total = 0;
    for (int l = 0; l < LANES_PER_EYE; l++) total += image_samples[eye][l][layer];
    return total;
  endfunction

  // Head-locked quad in the vertical plane x = offset of head space, which
  // holds one eye's centre. The quaternion (1/2, 1/2, 1/2, 1/2) is exact in
  // FP32 and maps the layer's z axis onto head x, so that eye's origin lies
  // exactly in the quad's plane and every one of its rays is a miss.
  function automatic tb_layer_t edge_quad(input real offset, input int seed);
    tb_layer_t layer;
    tb_pose_t  pose;
    pose.x = '{0.5, 0.5, 0.5, 0.5};
    pose.p = '{round_fp32(offset), 0.0, -2.0};
    layer = u_env.quad(pose, 1.2, 2.0, 96, 160, seed, FMT_RGBA8);
    layer.head_locked = 1'b1;
    return layer;
  endfunction

  initial begin
    tb_layer_t layer;
    tb_pose_t  pose;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0100_4010);

    u_env.write_layer(EDGE_LEFT, edge_quad(-EYE_OFFSET, 201));
    u_env.write_layer(EDGE_RIGHT, edge_quad(EYE_OFFSET, 202));

    // Wholly behind, facing the viewer, large enough that a projection
    // without the near-plane clip would cover the view
    layer = u_env.quad(pose_facing(2.0, 180.0, 0.0, 0.0, 0.0, 0.0), 3.0, 3.0, 128, 128, 203,
                       FMT_RGBA8, 1'b1);
    u_env.write_layer(BEHIND, layer);

    // Floor under the viewer from 2.5 m ahead to 3.5 m behind
    pose  = pose_axis_angle(1.0, 0.0, 0.0, -PI / 2.0, 0.2, -1.2, 0.5);
    layer = u_env.quad(pose, 4.0, 6.0, 256, 384, 204, FMT_RGBA8_SRGB);
    u_env.write_layer(FLOOR, layer);

    // Translucent wall on the left from 2 m ahead to 2 m behind
    pose  = pose_axis_angle(0.0, 1.0, 0.0, PI / 2.0, -1.0, 0.1, 0.0);
    layer = u_env.quad(pose, 4.0, 1.6, 200, 80, 205, FMT_RGB10A2, 1'b1, 1'b1);
    u_env.write_layer(WALL, layer);

    u_env.commit();
    u_env.u_pose.max_angle = 3.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();

    // Samples per eye and layer
    for (int e = 0; e < EYES; e++) begin
      $display(
          "FIGURE eye %0d samples: edge-on left %0d, edge-on right %0d, behind %0d, floor %0d, wall %0d",
          e, samples_of(e, EDGE_LEFT), samples_of(e, EDGE_RIGHT), samples_of(e, BEHIND),
          samples_of(e, FLOOR), samples_of(e, WALL));
    end
    if (samples_of(0, EDGE_LEFT) != 0)
      sb.error("the left eye sampled the quad whose plane holds its origin");
    if (samples_of(1, EDGE_RIGHT) != 0)
      sb.error("the right eye sampled the quad whose plane holds its origin");
    for (int e = 0; e < EYES; e++) begin
      if (samples_of(e, BEHIND) != 0) sb.error($sformatf("eye %0d sampled the quad behind it", e));
      if (samples_of(e, FLOOR) == 0 || samples_of(e, WALL) == 0)
        sb.error($sformatf("eye %0d never sampled the floor or the wall", e));
    end

    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
