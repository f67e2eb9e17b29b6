// =============================================================================
// tb_model_alternatives.sv : accepted levels and edge misses of the model
// =============================================================================

module tb_model_alternatives;
  import slv_pkg::*;
  import slv_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  localparam int LEVELS = 13;
  localparam longint unsigned BASE_OPAQUE = 64'h0001_0000;
  localparam longint unsigned BASE_GLASS = 64'h0002_0000;
  localparam logic [29:0] BACKGROUND = {10'd700, 10'd300, 10'd100};
  localparam int COLUMN = 160;
  localparam int ROW = 102;

  slv_tb_memory memory;
  slv_tb_model model;
  int errors;

  // Every level of a one-texel texture has its own colour, premultiplied
  function automatic logic [31:0] level_texel(input int level, input int alpha);
    return {
      8'(alpha),
      8'((90 + 173 * level) % 256 * alpha / 255),
      8'((211 + 59 * level * level) % 256 * alpha / 255),
      8'((37 + 101 * level) % 256 * alpha / 255)
    };
  endfunction

  function automatic tb_layer_t one_texel_layer(input longint unsigned base);
    tb_layer_t layer;
    layer = '{default: 0};
    layer.enable = 1'b1;
    layer.eye_mask = 2'b11;
    layer.use_alpha = 1'b1;
    layer.format = FMT_RGBA8;
    layer.levels = LEVELS;
    layer.tex_base = base;
    layer.w0 = 1;
    layer.h0 = 1;
    return layer;
  endfunction

  // Layer space is the eye's moved by (a, b, 1), so the ray (x, y) meets the
  // plane at u = a + x, v = b + y
  function automatic tb_mat_t shifted(input real a, input real b);
    tb_mat_t m;
    m = mat_identity();
    m.e[0][3] = a;
    m.e[1][3] = b;
    m.e[2][3] = 1.0;
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected pixels, from the blend and dither rules alone
  // ---------------------------------------------------------------------------
  typedef struct {
    bit  present;
    real rgba[4];
  } contribution_t;

  function automatic contribution_t texel_of(input int level, input int alpha);
    contribution_t value;
    logic [31:0] word;
    word = level_texel(level, alpha);
    value.present = 1'b1;
    for (int k = 0; k < 4; k++) value.rgba[k] = word[8*k+:8] / 255.0;
    return value;
  endfunction

  function automatic contribution_t miss();
    contribution_t value;
    value.present = 1'b0;
    value.rgba = '{0.0, 0.0, 0.0, 0.0};
    return value;
  endfunction

  function automatic logic [29:0] expected_pixel(input contribution_t back,
                                                 input contribution_t front);
    int  pattern[4] [4];
    real colour [3];
    int  value  [3];
    pattern = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};
    for (int k = 0; k < 3; k++) begin
      colour[k] = BACKGROUND[10*k+:10] / 1023.0;
      if (back.present) colour[k] = back.rgba[k] + (1.0 - back.rgba[3]) * colour[k];
      if (front.present) colour[k] = front.rgba[k] + (1.0 - front.rgba[3]) * colour[k];
      value[k] = int'($floor(1023.0 * colour[k] + (pattern[ROW%4][COLUMN%4] + 0.5) / 16.0));
      if (value[k] > 1023) value[k] = 1023;
    end
    return {10'(value[2]), 10'(value[1]), 10'(value[0])};
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void fail(input string message);
    errors++;
    $display("ERROR: %s", message);
  endfunction

  // One lane of the model for a ray at x = u - 0.5 through the layer
  function automatic tb_lane_expect_t lane_at(input tb_layer_t layer, input real u,
                                              input real lambda);
    tb_lane_expect_t wanted;
    tb_hit_t hit;
    wanted = '{default: 0};
    hit = model.ray_hit(layer, shifted(0.5, 0.5), u - 0.5, 0.0);
    wanted.listed = 1'b1;
    model.lane_values(layer, hit, lambda, wanted);
    return wanted;
  endfunction

  function automatic bit lane_accepts(input tb_lane_expect_t wanted, input contribution_t value);
    for (int k = 0; k < wanted.values; k++) begin
      bit same;
      same = 1'b1;
      for (int c = 0; c < 4; c++) if (fabs(wanted.rgba[k][c] - value.rgba[c]) > 1.0e-9) same = 0;
      if (same) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Accepted pixels of one pixel with the given lanes, in a one-pixel row pair
  function automatic slv_tb_rowpair pixel_of(input tb_lane_expect_t lanes[LAYER_LIMIT]);
    slv_tb_rowpair rp;
    logic [29:0] accepted[$];
    rp = new(0, 1, ROW & ~1, 1);
    rp.ambiguous[ROW%2] = model.pixel_values(BACKGROUND, COLUMN, ROW, lanes, accepted);
    rp.pixel[ROW%2] = accepted[0];
    rp.first[ROW%2] = 0;
    rp.alternatives[ROW%2] = accepted.size();
    foreach (accepted[k]) rp.alt_pixel.push_back(accepted[k]);
    return rp;
  endfunction

  function automatic void expect_pixel(input string name, input slv_tb_rowpair rp,
                                       input logic [29:0] produced, input bit accepted);
    logic [29:0] nearest;
    int error;
    error = rp.closest(ROW % 2, produced, nearest);
    if (accepted && error != 0)
      fail($sformatf(
           "%s: 0x%08h not accepted, nearest 0x%08h off by %0d", name, produced, nearest, error));
    if (!accepted && error <= 3)
      fail($sformatf("%s: 0x%08h accepted, within %0d of 0x%08h", name, produced, error, nearest));
  endfunction

  function automatic void expect_count(input string name, input slv_tb_rowpair rp, input int count);
    if (rp.alternatives[ROW%2] != count)
      fail($sformatf("%s: %0d accepted pixels, expected %0d", name, rp.alternatives[ROW%2], count));
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    tb_layer_t opaque;
    tb_layer_t glass;
    tb_lane_expect_t wanted;
    tb_lane_expect_t lanes[LAYER_LIMIT];
    slv_tb_rowpair rp;
    contribution_t fine;
    contribution_t coarse;
    contribution_t wrong;
    contribution_t glass_fine;
    contribution_t glass_coarse;

    errors = 0;
    memory = new();
    model  = new(memory, LAYER_LIMIT);
    opaque = one_texel_layer(BASE_OPAQUE);
    glass  = one_texel_layer(BASE_GLASS);
    for (int level = 0; level < LEVELS; level++) begin
      memory.write_word(texel_address(BASE_OPAQUE, 1, 1, level, 0, 0), level_texel(level, 255));
      memory.write_word(texel_address(BASE_GLASS, 1, 1, level, 0, 0), level_texel(level, 128));
    end
    fine   = texel_of(3, 255);
    coarse = texel_of(4, 255);
    wrong  = texel_of(5, 255);
    foreach (lanes[n]) lanes[n] = '{default: 0};

    // Inside, 0.0015 texel from the right edge, LOD 3.0018
    wanted = lane_at(opaque, 0.9985, 3.0018);
    if (!wanted.in_rect || !wanted.near_edge || wanted.level != 4)
      fail($sformatf(
           "edge and boundary: inside %0d edge %0d level %0d, expected 1 1 4",
           wanted.in_rect,
           wanted.near_edge,
           wanted.level
           ));
    if (wanted.values != 3) fail($sformatf("edge and boundary: %0d lane values", wanted.values));
    if (!lane_accepts(wanted, coarse)) fail("edge and boundary: level 4 not among the lane values");
    if (!lane_accepts(wanted, fine)) fail("edge and boundary: level 3 not among the lane values");
    if (!lane_accepts(wanted, miss())) fail("edge and boundary: miss not among the lane values");
    lanes[2] = wanted;
    rp = pixel_of(lanes);
    expect_count("edge and boundary", rp, 3);
    if (rp.pixel[ROW%2] !== expected_pixel(miss(), coarse))
      fail("edge and boundary: nominal pixel is not level 4");
    expect_pixel("edge and boundary, level 4", rp, expected_pixel(miss(), coarse), 1);
    expect_pixel("edge and boundary, level 3", rp, expected_pixel(miss(), fine), 1);
    expect_pixel("edge and boundary, miss", rp, BACKGROUND, 1);
    expect_pixel("edge and boundary, level 5", rp, expected_pixel(miss(), wrong), 0);
    expect_pixel("edge and boundary, grey", rp, {10'd512, 10'd512, 10'd512}, 0);

    // Outside by 0.002 texel, LOD 2.9 from below the same boundary
    wanted = lane_at(opaque, 1.002, 2.9);
    if (wanted.in_rect || !wanted.near_edge || wanted.level != 3 || wanted.values != 3)
      fail($sformatf(
           "outside: inside %0d edge %0d level %0d values %0d, expected 0 1 3 3",
           wanted.in_rect,
           wanted.near_edge,
           wanted.level,
           wanted.values
           ));
    lanes[2] = wanted;
    rp = pixel_of(lanes);
    expect_count("outside", rp, 3);
    if (rp.pixel[ROW%2] !== BACKGROUND) fail("outside: nominal pixel is not the background");
    expect_pixel("outside, level 3", rp, expected_pixel(miss(), fine), 1);
    expect_pixel("outside, level 4", rp, expected_pixel(miss(), coarse), 1);
    expect_pixel("outside, level 5", rp, expected_pixel(miss(), wrong), 0);

    // Away from the edge the miss is not accepted
    wanted = lane_at(opaque, 0.5, 3.0018);
    lanes[2] = wanted;
    rp = pixel_of(lanes);
    expect_count("boundary only", rp, 2);
    expect_pixel("boundary only, level 3", rp, expected_pixel(miss(), fine), 1);
    expect_pixel("boundary only, level 4", rp, expected_pixel(miss(), coarse), 1);
    expect_pixel("boundary only, miss", rp, BACKGROUND, 0);

    // Away from a level boundary the other level is not accepted
    wanted = lane_at(opaque, 0.9985, 3.5);
    lanes[2] = wanted;
    rp = pixel_of(lanes);
    expect_count("edge only", rp, 2);
    expect_pixel("edge only, level 4", rp, expected_pixel(miss(), coarse), 1);
    expect_pixel("edge only, miss", rp, BACKGROUND, 1);
    expect_pixel("edge only, level 3", rp, expected_pixel(miss(), fine), 0);

    // A translucent layer in front, at an edge and a boundary too, varies
    // on its own, so every pair of the two layers' values is accepted
    lanes[2] = lane_at(opaque, 0.9985, 3.0018);
    lanes[9] = lane_at(glass, 0.002, 3.0018);
    glass_fine = texel_of(3, 128);
    glass_coarse = texel_of(4, 128);
    rp = pixel_of(lanes);
    expect_count("two layers", rp, 9);
    if (!rp.ambiguous[ROW%2]) fail("two layers: pixel not marked ambiguous");
    expect_pixel("two layers, level 3 under level 4", rp, expected_pixel(fine, glass_coarse), 1);
    expect_pixel("two layers, miss under level 3", rp, expected_pixel(miss(), glass_fine), 1);
    expect_pixel("two layers, level 4 under a miss", rp, expected_pixel(coarse, miss()), 1);
    expect_pixel("two layers, both missed", rp, BACKGROUND, 1);
    expect_pixel("two layers, level 5 under level 3", rp, expected_pixel(wrong, glass_fine), 0);

    // A layer that the binner may drop is also accepted as absent
    lanes[9] = '{default: 0};
    lanes[2] = lane_at(opaque, 0.5, 3.5);
    lanes[2].maybe = 1'b1;
    rp = pixel_of(lanes);
    expect_count("maybe kept", rp, 2);
    if (rp.pixel[ROW%2] !== BACKGROUND) fail("maybe kept: nominal pixel is not the background");
    expect_pixel("maybe kept, level 4", rp, expected_pixel(miss(), coarse), 1);
    expect_pixel("maybe kept, level 3", rp, expected_pixel(miss(), fine), 0);

    if (errors == 0) begin
      $display("PASS tb_model_alternatives");
    end else begin
      $display("FAIL tb_model_alternatives: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
