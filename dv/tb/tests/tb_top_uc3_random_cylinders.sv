// =============================================================================
// tb_top_uc3_random_cylinders.sv : random cylinders seen from inside and outside
// =============================================================================

module tb_top_uc3_random_cylinders #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  localparam real TWO_PI = 2.0 * PI;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("uc3_random_cylinders"),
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

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // Axis tilted up to the given angle, then turned about y by the yaw. At
  // yaw 0 the arc is centred straight ahead of the axis, the seam behind.
  function automatic tb_pose_t cylinder_pose(input real yaw, input real max_tilt_degrees,
                                             input real px, input real py, input real pz);
    tb_pose_t pose;
    real      tilt;
    tilt = u_env.uniform(-max_tilt_degrees, max_tilt_degrees) * PI / 180.0;
    pose = quat_mul(
        pose_axis_angle(
            0.0, 1.0, 0.0, yaw, px, py, pz
        ),
        pose_axis_angle(
            1.0, 0.0, u_env.uniform(-1.0, 1.0), tilt, 0.0, 0.0, 0.0)
    );
    return pose;
  endfunction

  // Wall around the viewer, with the eye off its axis by up to 0.55 radii
  function automatic tb_layer_t inside_cylinder(input real radius, input real central_angle,
                                                input real yaw, input int seed,
                                                input bit translucent);
    tb_layer_t layer;
    tb_pose_t  pose;
    real offset, bearing, height;
    int w0, h0, format;
    offset = u_env.uniform(0.1, 0.55) * radius;
    bearing = u_env.uniform(0.0, TWO_PI);
    height = u_env.uniform(0.9, 2.4);
    pose = cylinder_pose(yaw, 8.0, offset * $sin(bearing), u_env.uniform(-0.3, 0.3),
                         offset * $cos(bearing));
    w0 = 256 + int'($urandom % 769);
    h0 = 64 + int'($urandom % 193);
    format = int'($urandom % 3);
    layer = u_env.cylinder(
        pose,
        radius,
        central_angle,
        radius * central_angle / height,
        w0,
        h0,
        seed,
        format,
        translucent,
        translucent && $urandom % 2
    );
    layer.lod_bias = real'(int'($urandom % 33) - 16) / 16.0;
    return layer;
  endfunction

  // Drum in front of the viewer, whose axis stays at least 0.9 m outside
  // its radius. Its opening is turned at random, or to within about 57
  // degrees of the viewer so that the far side shows through it.
  function automatic tb_layer_t outside_cylinder(input int seed, input bit open_to_viewer);
    tb_layer_t layer;
    tb_pose_t  pose;
    real radius, distance, bearing, central_angle, height, yaw;
    int w0, h0, format;
    radius = u_env.uniform(0.2, 0.6);
    distance = radius + u_env.uniform(0.9, 2.4);
    bearing = u_env.uniform(-25.0, 25.0) * PI / 180.0;
    central_angle = u_env.uniform(1.0, TWO_PI - 0.003);
    height = u_env.uniform(0.4, 1.2);
    yaw = open_to_viewer ? bearing + u_env.uniform(-1.0, 1.0) : u_env.uniform(0.0, TWO_PI);
    pose = cylinder_pose(yaw, 25.0, -distance * $sin(bearing), u_env.uniform(-0.3, 0.3),
                         -distance * $cos(bearing));
    w0 = 64 + int'($urandom % 449);
    h0 = 32 + int'($urandom % 161);
    format = int'($urandom % 3);
    layer = u_env.cylinder(
        pose,
        radius,
        central_angle,
        radius * central_angle / height,
        w0,
        h0,
        seed,
        format,
        1'b1,
        1'($urandom)
    );
    layer.lod_bias = real'(int'($urandom % 33) - 16) / 16.0;
    return layer;
  endfunction

  // Seam crossings between neighbouring pixels and hits on the far side,
  // from the model under the identity head pose, so that a seed shows
  // what it reached
  function automatic void scene_figures(input int slot[4], output int seams[4],
                                        output int far_side[4]);
    slv_tb_cfg cfg;
    tb_mat_t   m;
    tb_hit_t left_hit, right_hit;
    real x, y;
    cfg = new();
    cfg.decode(sb.committed, MAX_LAYERS);
    for (int n = 0; n < 4; n++) begin
      seams[n] = 0;
      far_side[n] = 0;
      m = sb.model.transform(cfg, pose_identity(), 0, slot[n]);
      for (int r = 0; r < cfg.height; r += 2) begin
        for (int c = 0; c < cfg.width; c += 2) begin
          sb.model.pixel_ray(cfg, 0, c, r, x, y);
          left_hit = sb.model.ray_hit(cfg.layer[slot[n]], m, x, y);
          sb.model.pixel_ray(cfg, 0, c + 1, r, x, y);
          right_hit = sb.model.ray_hit(cfg.layer[slot[n]], m, x, y);
          if (left_hit.point && right_hit.point && left_hit.surface == right_hit.surface && fabs(
                  left_hit.u - right_hit.u
              ) > cfg.layer[slot[n]].w0 / 2.0)
            seams[n]++;
          if (left_hit.in_rect && left_hit.surface == 1) far_side[n]++;
        end
      end
    end
  endfunction

  initial begin
    tb_layer_t layer   [4];
    int        seams   [4];
    int        far_side[4];
    int        slot    [4];
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'($urandom));

    // An opaque wall of just under 2 pi with its seam near straight ahead,
    // a second wall of any angle with its seam anywhere, and two drums
    layer[0] = inside_cylinder(
        u_env.uniform(
            1.2, 2.5
        ),
        TWO_PI - u_env.uniform(
            0.002, 0.05
        ),
        PI + u_env.uniform(
            -0.15, 0.15
        ),
        310,
        1'b0
    );
    layer[1] = inside_cylinder(
        u_env.uniform(
            3.0, 5.0
        ),
        u_env.uniform(
            0.5, TWO_PI - 0.003
        ),
        u_env.uniform(
            0.0, TWO_PI
        ),
        311,
        1'b1
    );
    layer[2] = outside_cylinder(312, 1'b0);
    layer[3] = outside_cylinder(313, 1'b1);
    for (int n = 0; n < 4; n++) begin
      slot[n] = n * (MAX_LAYERS / 4) + int'($urandom % (MAX_LAYERS / 4));
      u_env.write_layer(slot[n], layer[n]);
      $display(
          "SCENE layer %0d: radius %0.3f, angle %0.4f, aspect %0.3f, %0d x %0d texels, format %0d, alpha %0d, bias %0.4f, at (%0.3f, %0.3f, %0.3f)",
          slot[n], layer[n].size_a, layer[n].size_b, layer[n].size_c, layer[n].w0, layer[n].h0,
          layer[n].format, layer[n].use_alpha, layer[n].lod_bias, layer[n].pose.p[0],
          layer[n].pose.p[1], layer[n].pose.p[2]);
    end
    u_env.commit();
    scene_figures(slot, seams, far_side);
    for (int n = 0; n < 4; n++)
    $display(
        "FIGURE layer %0d in the left eye at rest: %0d seam crossings, %0d of 16384 pixels sampled on the far side",
        slot[n],
        seams[n],
        far_side[n]
    );
    if (seams[0] == 0) sb.error("the seam of the wall around the viewer is out of view");
    if (far_side[3] == 0) sb.error("the far side of the open drum is out of view");

    // The head turns up to 5 degrees and moves up to 4 cm between slices
    u_env.u_pose.max_angle = 5.0;
    u_env.u_pose.max_shift = 0.04;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();

    for (int n = 0; n < 4; n++)
    $display("FIGURE layer %0d lane samples %0d", slot[n], samples_of(slot[n]));
    if (samples_of(slot[0]) == 0) sb.error("the wall around the viewer was never sampled");
    if (sb.samples_unplaced != 0)
      sb.error($sformatf("%0d lane samples could not be placed in a frame", sb.samples_unplaced));
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
