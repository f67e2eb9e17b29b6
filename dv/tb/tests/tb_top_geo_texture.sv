// =============================================================================
// tb_top_geo_texture.sv : texture sizes, level counts and texel values at limits
// =============================================================================

module tb_top_geo_texture #(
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
      .TEST_NAME      ("geo_texture"),
      .WATCHDOG_CYCLES(700_000)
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
  // Texel values
  // ---------------------------------------------------------------------------
  typedef enum int {
    TEXELS_ALPHA_EDGES,
    TEXELS_SRGB_EDGES,
    TEXELS_WIDE_EDGES,
    TEXELS_LEVEL_COLOURS
  } texels_e;

  localparam int EDGE_CODES = 10;
  localparam int EDGE_CODE[EDGE_CODES] = '{0, 1, 2, 3, 10, 11, 244, 252, 254, 255};

  // Codes rise from 0 to 255 and fall back over 62 texels, by single steps
  // near both ends and at most 28 between neighbours, so that the 1/1024
  // texel allowed in a filter weight moves a pixel by well under 1 LSB
  localparam int PROFILE_STEPS = 31;
  localparam int PROFILE[PROFILE_STEPS] = '{
      0,
      0,
      0,
      1,
      1,
      2,
      3,
      5,
      8,
      12,
      20,
      32,
      48,
      72,
      100,
      128,
      156,
      184,
      208,
      224,
      236,
      243,
      247,
      250,
      252,
      253,
      254,
      254,
      255,
      255,
      255
  };

  // Neighbouring texels at any two codes of the edges, which a fraction
  // bit of the filter weight can move by 1 LSB
  bit sharp;

  initial sharp = $test$plusargs("sharp");

  function automatic int edge_code();
    return EDGE_CODE[$urandom%EDGE_CODES];
  endfunction

  function automatic int profile(input int t);
    int m;
    m = t % (2 * PROFILE_STEPS);
    if (m < 0) m += 2 * PROFILE_STEPS;
    return (m < PROFILE_STEPS) ? PROFILE[m] : PROFILE[2*PROFILE_STEPS-1-m];
  endfunction

  // Codes near 0 and near 1 only
  function automatic int wide_code();
    int code;
    code = int'($urandom % 3);
    return ($urandom % 2) ? code : 1023 - code;
  endfunction

  function automatic logic [31:0] sharp_texel(input texels_e kind, input int level);
    case (kind)
      TEXELS_ALPHA_EDGES:
      return {
        8'(EDGE_CODE[$urandom%4+6*($urandom%2)]), 8'(edge_code()), 8'(edge_code()), 8'(edge_code())
      };
      TEXELS_SRGB_EDGES:
      return {8'(edge_code()), 8'(edge_code()), 8'(edge_code()), 8'(edge_code())};
      TEXELS_WIDE_EDGES:
      return {2'($urandom), 10'(wide_code()), 10'(wide_code()), 10'(wide_code())};
      default: return {8'(255 - level), 8'(20 * level), 8'(250 - 19 * level), 8'(13 * level)};
    endcase
  endfunction

  // Each channel on the profile at its own phase, so that colour exceeds
  // alpha in places. RGB10A2 alpha takes its four codes in bands.
  function automatic logic [31:0] smooth_texel(input texels_e kind, input int level, input int x,
                                               input int y);
    int t;
    t = x + y + 7 * level;
    case (kind)
      TEXELS_WIDE_EDGES:
      return {
        2'(profile(t + 40) / 64),
        10'(4 * profile(t + 20) + profile(t + 20) / 64),
        10'(4 * profile(t + 10) + profile(t + 10) / 64),
        10'(4 * profile(t) + profile(t) / 64)
      };
      TEXELS_LEVEL_COLOURS: return sharp_texel(kind, level);
      default:
      return {8'(profile(t + 45)), 8'(profile(t + 30)), 8'(profile(t + 15)), 8'(profile(t))};
    endcase
  endfunction

  function automatic logic [31:0] texel(input texels_e kind, input int level, input int x,
                                        input int y);
    return sharp ? sharp_texel(kind, level) : smooth_texel(kind, level, x, y);
  endfunction

  // Overwrites the whole chain of a layer's texture
  function automatic void fill(input tb_layer_t layer, input texels_e kind);
    int levels;
    levels = (layer.levels < 1) ? 1 : (layer.levels > 13) ? 13 : layer.levels;
    for (int level = 0; level < levels; level++) begin
      for (int y = 0; y < level_width(layer.h0, level); y++) begin
        for (int x = 0; x < level_width(layer.w0, level); x++) begin
          sb.memory.write_word(texel_address(layer.tex_base, layer.w0, layer.h0, level, x, y),
                               texel(kind, level, x, y));
        end
      end
    end
  endfunction

  // Panel in one of six places of the view, three across and two down
  function automatic tb_pose_t place(input int column, input int row, input real distance);
    return pose_facing(
        distance,
        28.0 * (column - 1),
        row ? -18.0 : 18.0,
        u_env.uniform(
            -25.0, 25.0
        ),
        u_env.uniform(
            -25.0, 25.0
        ),
        u_env.uniform(
            -20.0, 20.0)
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  localparam int BACKDROP = 0;
  localparam int TALL = 1;
  localparam int THIN = 2;
  localparam int SINGLE = 3;
  localparam int ADDITIVE = 4;
  localparam int IGNORED_ALPHA = 5;
  localparam int SRGB_OPAQUE = 6;
  localparam int RESERVED = 7;
  localparam int LAYERS = 8;

  tb_layer_t layer[LAYERS];

  initial begin
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background({10'd1023, 10'd0, 10'd1});

    // Opaque backdrop with the widest texture and the longest chain
    layer[BACKDROP] = u_env.quad(pose_facing(3.0, 0.0, 0.0, 0.0, 10.0, 5.0), 8.0, 7.0, 4096, 4, 50);

    // Tallest texture, sRGB colour near 0 and 1 with straight alpha at its ends
    layer[TALL] = u_env.quad(place(0, 0, 2.0), 0.9, 0.7, 4, 4096, 51, FMT_RGBA8_SRGB, 1'b1, 1'b1);
    fill(layer[TALL], TEXELS_ALPHA_EDGES);

    // One texel wide, LEVELS written as 0, premultiplied RGB10A2 at its limits
    layer[THIN] = u_env.quad(place(1, 0, 2.0), 0.9, 0.7, 1, 200, 52, FMT_RGB10A2, 1'b1, 1'b0);
    layer[THIN].levels = 0;
    fill(layer[THIN], TEXELS_WIDE_EDGES);

    // One texel with thirteen levels of one texel each, at the largest bias
    layer[SINGLE] = u_env.quad(place(2, 0, 2.0), 0.9, 0.7, 1, 1, 53, FMT_RGBA8, 1'b1, 1'b1);
    layer[SINGLE].levels = 13;
    layer[SINGLE].tex_base = u_env.add_texture(1, 1, 13, 53, FMT_RGBA8);
    layer[SINGLE].lod_bias = 127.0 / 16.0;
    fill(layer[SINGLE], TEXELS_LEVEL_COLOURS);

    // Premultiplied colour above its alpha, so the blend reaches its clamp
    layer[ADDITIVE] = u_env.quad(place(0, 1, 1.9), 1.1, 0.8, 64, 64, 54, FMT_RGBA8, 1'b1, 1'b0);
    fill(layer[ADDITIVE], TEXELS_SRGB_EDGES);

    // Texture alpha ignored over texels whose alpha is at its ends, smallest bias
    layer[IGNORED_ALPHA] =
        u_env.quad(place(1, 1, 2.0), 0.9, 0.7, 64, 48, 55, FMT_RGBA8, 1'b0, 1'b1);
    layer[IGNORED_ALPHA].lod_bias = -8.0;
    fill(layer[IGNORED_ALPHA], TEXELS_ALPHA_EDGES);

    // Opaque sRGB with every code near 0 and 1, one level, magnified
    layer[SRGB_OPAQUE] = u_env.quad(place(2, 1, 2.1), 1.1, 0.8, 16, 16, 56, FMT_RGBA8_SRGB);
    layer[SRGB_OPAQUE].levels = 1;
    fill(layer[SRGB_OPAQUE], TEXELS_SRGB_EDGES);

    // Reserved format, which decodes as RGBA8, straight over the others
    layer[RESERVED] = u_env.quad(
        pose_facing(
            1.6, -8.0, 0.0, 10.0, -20.0, 30.0
        ),
        1.6,
        0.5,
        128,
        40,
        57,
        FMT_RESERVED,
        1'b1,
        1'b1
    );

    for (int n = 0; n < LAYERS; n++) u_env.write_layer(n * MAX_LAYERS / LAYERS, layer[n]);
    u_env.commit();
    u_env.u_pose.max_angle = 3.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    tb_geo_hits_pkg::check_whole_eyes();
    sb.check_accuracy(2 * 256 * 256);

    // Every layer must have been sampled
    for (int n = 0; n < LAYERS; n++) begin
      $display("FIGURE layer %0d: %0d lane samples", n * MAX_LAYERS / LAYERS, samples_of(
               n * MAX_LAYERS / LAYERS));
      if (samples_of(n * MAX_LAYERS / LAYERS) == 0)
        sb.error($sformatf("layer %0d was never sampled", n * MAX_LAYERS / LAYERS));
    end
    u_env.finish();
  end

endmodule
