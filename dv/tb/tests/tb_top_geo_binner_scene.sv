// =============================================================================
// tb_top_geo_binner_scene.sv : small, grazing, edge-on and behind layers
// =============================================================================

module tb_top_geo_binner_scene #(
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
      .TEST_NAME      ("geo_binner_scene"),
      .WATCHDOG_CYCLES(900_000)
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

      tb_geo_hit_record #(
          .EYE(e)
      ) u_record (
          .clk   (u_env.clk),
          .rst_n (u_env.rst_n),
          .valid (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid),
          .tag   (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag),
          .sample(u_env.g_probe_eye[e].g_probe_lane[l].u_probe.sample)
      );
    end
  end

  function automatic longint samples_of(input int layer);
    longint total;
    total = 0;
    for (int e = 0; e < EYES; e++)
    for (int l = 0; l < LANES_PER_EYE; l++) total += image_samples[e][l][layer];
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Layer kinds
  // ---------------------------------------------------------------------------
  typedef enum int {
    KIND_SMALL,
    KIND_GRAZING,
    KIND_EDGE_ON,
    KIND_BEHIND,
    KIND_ACROSS_EYE,
    KIND_LARGEST,
    KIND_STACKED,
    KIND_POLE,
    KIND_RIM
  } kind_e;

  localparam int RANDOM_KINDS = 8;
  localparam kind_e RANDOM_KIND[RANDOM_KINDS] = '{
      KIND_SMALL,
      KIND_GRAZING,
      KIND_EDGE_ON,
      KIND_BEHIND,
      KIND_ACROSS_EYE,
      KIND_LARGEST,
      KIND_POLE,
      KIND_RIM
  };
  localparam real LARGEST_SIZE = 1048576.0;

  int format_turn = 0;

  function automatic int next_format();
    format_turn++;
    return format_turn % 3;
  endfunction

  // Direction of the view, kept inside the lens of the default optics
  function automatic real view_yaw();
    return u_env.uniform(-42.0, 42.0);
  endfunction

  function automatic real view_pitch();
    return u_env.uniform(-38.0, 38.0);
  endfunction

  // A quad from one pixel down to a few millimetres across, each one
  // random in the view, so that many fall across cell borders and the
  // edges of the view
  function automatic tb_layer_t small_quad(input int seed);
    real distance, size;
    distance = u_env.uniform(1.0, 3.0);
    size = distance * u_env.uniform(0.004, 0.06);
    return u_env.quad(
        pose_facing(
            distance,
            ($urandom % 4 == 0) ? (($urandom % 2) ? 49.0 : -49.0) : view_yaw(),
            view_pitch(),
            u_env.uniform(
                -60.0, 60.0
            ),
            u_env.uniform(
                -60.0, 60.0
            ),
            u_env.uniform(
                -90.0, 90.0)
        ),
        size,
        size * u_env.uniform(
            0.5, 2.0
        ),
        8,
        8,
        seed,
        next_format(),
        1'($urandom),
        1'($urandom)
    );
  endfunction

  // A long quad turned within a degree or two of edge-on
  function automatic tb_layer_t grazing_quad(input int seed);
    real tilt;
    tilt = ($urandom % 2 ? 1.0 : -1.0) * u_env.uniform(87.5, 89.8);
    return u_env.quad(
        pose_facing(
            u_env.uniform(
                1.5, 3.0
            ),
            view_yaw(),
            view_pitch(),
            ($urandom % 2) ? tilt : 0.0,
            ($urandom % 2) ? 0.0 : tilt,
            u_env.uniform(
                -30.0, 30.0)
        ),
        u_env.uniform(
            1.5, 3.0
        ),
        u_env.uniform(
            0.6, 1.5
        ),
        64,
        32,
        seed,
        next_format(),
        1'($urandom),
        1'($urandom)
    );
  endfunction

  // A head-locked quad whose plane passes a few millimetres beside an eye.
  // Nearer than that, pixel rays could meet it between the eye and the near
  // plane, where a listing is not guaranteed.
  function automatic tb_layer_t edge_on_quad(input int seed);
    tb_layer_t layer;
    tb_pose_t  pose;
    real       offset;
    offset = (($urandom % 2) ? 0.032 : -0.032) +
        (($urandom % 2) ? 1.0 : -1.0) * u_env.uniform(0.003, 0.006);
    pose = quat_mul(
        pose_axis_angle(
            0.0, 1.0, 0.0, PI / 2.0, 0.0, 0.0, 0.0
        ),
        pose_axis_angle(
            0.0, 0.0, 1.0, u_env.uniform(-0.5, 0.5), 0.0, 0.0, 0.0)
    );
    pose.p[0] = round_fp32(offset);
    pose.p[1] = round_fp32(u_env.uniform(-0.3, 0.3));
    pose.p[2] = round_fp32(-u_env.uniform(0.8, 1.6));
    layer = u_env.quad(pose, 2.0, 1.0, 64, 32, seed, next_format(), 1'b1, 1'($urandom));
    layer.head_locked = 1'b1;
    return layer;
  endfunction

  // A quad behind the viewer, facing it or turned away
  function automatic tb_layer_t behind_quad(input int seed);
    return u_env.quad(
        pose_facing(
            u_env.uniform(
                0.3, 2.0
            ),
            180.0 + u_env.uniform(
                -60.0, 60.0
            ),
            u_env.uniform(
                -40.0, 40.0
            ),
            0.0,
            ($urandom % 2) ? 180.0 : 0.0,
            0.0
        ),
        1.5,
        1.5,
        32,
        32,
        seed,
        next_format(),
        1'b0,
        1'b0
    );
  endfunction

  // A steeply tilted quad whose rectangle reaches past the eyes, so it
  // crosses the near plane. Its plane passes at least 4 mm from the head
  // centre and can come within the near plane of an eye.
  function automatic tb_layer_t across_eye_quad(input int seed);
    return u_env.quad(
        pose_facing(
            u_env.uniform(
                0.05, 0.3
            ),
            view_yaw(),
            view_pitch(),
            u_env.uniform(
                60.0, 85.0
            ),
            u_env.uniform(
                -20.0, 20.0
            ),
            u_env.uniform(
                -90.0, 90.0)
        ),
        8.0,
        8.0,
        128,
        128,
        seed,
        next_format(),
        1'b1,
        1'($urandom)
    );
  endfunction

  // The largest quad allowed, seen as a floor or a wall
  function automatic tb_layer_t largest_quad(input int seed);
    tb_layer_t layer;
    layer = u_env.quad(
        pose_facing(
            u_env.uniform(
                1.0, 4.0
            ),
            view_yaw(),
            ($urandom % 2) ? -50.0 : 0.0,
            u_env.uniform(
                -80.0, 80.0
            ),
            u_env.uniform(
                -40.0, 40.0
            ),
            u_env.uniform(
                -10.0, 10.0)
        ),
        LARGEST_SIZE,
        ($urandom % 2) ? LARGEST_SIZE : 0.5,
        64,
        64,
        seed,
        next_format(),
        1'b1,
        1'b0
    );
    return layer;
  endfunction

  // Translucent panels in a stack near the centre of the view, every other
  // one head-locked, so that several cells list five or more
  function automatic tb_layer_t stacked_quad(input int seed, input int depth);
    tb_layer_t layer;
    layer = u_env.quad(
        pose_facing(
            2.6 - 0.15 * depth,
            u_env.uniform(
                -6.0, 6.0
            ),
            u_env.uniform(
                -6.0, 6.0
            ),
            u_env.uniform(
                -20.0, 20.0
            ),
            u_env.uniform(
                -20.0, 20.0
            ),
            u_env.uniform(
                -45.0, 45.0)
        ),
        u_env.uniform(
            0.5, 1.0
        ),
        u_env.uniform(
            0.5, 1.0
        ),
        96,
        96,
        seed,
        next_format(),
        1'b1,
        1'($urandom)
    );
    layer.head_locked = depth % 2;
    return layer;
  endfunction

  // A thin pole seen from outside its radius
  function automatic tb_layer_t pole(input int seed);
    return u_env.cylinder(
        pose_facing(
            u_env.uniform(1.5, 3.0), view_yaw(), 0.0, 0.0, 0.0, u_env.uniform(-20.0, 20.0)
        ),
        u_env.uniform(
            0.01, 0.05
        ),
        u_env.uniform(
            1.0, 6.28
        ),
        u_env.uniform(
            0.05, 0.3
        ),
        16,
        64,
        seed,
        next_format(),
        1'b0,
        1'b0
    );
  endfunction

  // A head-locked cylinder whose surface passes 1 to 3 cm outside or
  // inside the head centre, ahead of it or behind it, with its arc turned
  // anywhere. The eyes then stay at least 6 mm from the surface, so no
  // pixel ray meets it between an eye and the near plane.
  function automatic tb_layer_t rim_cylinder(input int seed);
    tb_layer_t layer;
    real radius, distance, bearing;
    radius = u_env.uniform(0.8, 2.0);
    distance = radius + (($urandom % 2) ? 1.0 : -1.0) * u_env.uniform(0.01, 0.03);
    bearing = (($urandom % 2) ? PI : 0.0) + u_env.uniform(-0.1, 0.1);
    layer = u_env.cylinder(
        pose_axis_angle(
            0.0,
            1.0,
            0.0,
            u_env.uniform(
                0.0, 2.0 * PI
            ),
            distance * $sin(
                bearing
            ),
            u_env.uniform(
                -0.3, 0.3
            ),
            distance * $cos(
                bearing)
        ),
        radius,
        u_env.uniform(
            2.0, 6.2
        ),
        u_env.uniform(
            2.0, 4.0
        ),
        128,
        64,
        seed,
        next_format(),
        1'b1,
        1'b0
    );
    layer.head_locked = 1'b1;
    return layer;
  endfunction

  function automatic tb_layer_t make(input kind_e kind, input int seed, input int depth);
    case (kind)
      KIND_SMALL:      return small_quad(seed);
      KIND_GRAZING:    return grazing_quad(seed);
      KIND_EDGE_ON:    return edge_on_quad(seed);
      KIND_BEHIND:     return behind_quad(seed);
      KIND_ACROSS_EYE: return across_eye_quad(seed);
      KIND_LARGEST:    return largest_quad(seed);
      KIND_POLE:       return pole(seed);
      KIND_RIM:        return rim_cylinder(seed);
      default:         return stacked_quad(seed, depth);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // Kinds by layer index, low priority first. The stack takes six layers at
  // 16 and 8 layers, and the rest are drawn at random.
  kind_e     kind   [LAYER_LIMIT];
  int        depth;
  tb_layer_t layer;
  longint    filled;

  initial begin
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'($urandom));
    depth = 0;
    for (int n = 0; n < MAX_LAYERS; n++) begin
      if (MAX_LAYERS > 4 && n >= MAX_LAYERS / 2 - 3 && n < MAX_LAYERS / 2 + 3)
        kind[n] = KIND_STACKED;
      else kind[n] = RANDOM_KIND[$urandom%RANDOM_KINDS];
      layer = make(kind[n], 60 + n, depth);
      if (kind[n] == KIND_STACKED) depth++;
      u_env.write_layer(n, layer);
      $display("FIGURE layer %0d: %s%s", n, kind[n].name(),
               layer.head_locked ? ", head-locked" : "");
    end
    u_env.commit();
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    tb_geo_hits_pkg::check_whole_eyes();
    // Below four lanes a cell with more layers than lanes runs at half rate
    // and the streams may underflow, so only the slots not filled count
    filled = 0;
    if (LANES_PER_EYE < 4)
      for (int e = 0; e < EYES; e++)
      filled += sb.underflow_cycles[e] + sb.background_slots[e] + sb.background_either[e];
    sb.check_accuracy(2 * 256 * 256 - filled);
    for (int n = 0; n < MAX_LAYERS; n++)
    $display("FIGURE layer %0d: %0d lane samples", n, samples_of(n));
    u_env.finish();
  end

endmodule
