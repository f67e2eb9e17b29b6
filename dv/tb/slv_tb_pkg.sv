// =============================================================================
// slv_tb_pkg.sv : reference model and testbench state
// =============================================================================

package slv_tb_pkg;

  import slv_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam real PI = 3.14159265358979323846;
  localparam real MARGIN = 1.0 / 1024.0;
  localparam real NEAR_PLANE = 1.0 / 1024.0;
  localparam real EDGE_SLACK = 1.0 / 128.0;
  localparam real LEVEL_SLACK = 1.0 / 8.0;
  localparam int ALTERNATIVE_LAYERS = 4;
  localparam int LANE_VALUES = 3;
  localparam int TEXEL_FRACTION_BITS = 10;
  localparam real TEXEL_ONE = real'(1 << TEXEL_FRACTION_BITS);
  localparam int REG_WORDS = 'h1400 / 4;
  localparam int T_TAKE = 3000;
  localparam bit [255:0] UNWRITTEN_BEAT = {8{32'hDEAD_BEEF}};

  typedef struct {real e[3][4];} tb_mat_t;

  typedef struct {
    real x[4];
    real p[3];
  } tb_pose_t;

  // One layer as the model sees it, decoded from the register words
  typedef struct {
    bit              enable;
    bit              cylinder;
    bit              head_locked;
    bit [1:0]        eye_mask;
    bit              straight_alpha;
    bit              use_alpha;
    int              format;
    int              levels;
    real             lod_bias;
    tb_pose_t        pose;
    real             size_a;
    real             size_b;
    real             size_c;
    longint unsigned tex_base;
    int              w0;
    int              h0;
  } tb_layer_t;

  // Outcome of one ray against one layer. The depth is the hit's distance
  // in front of the eye along -z of eye space.
  typedef struct {
    bit  point;
    bit  in_rect;
    bit  near_edge;
    int  surface;
    real u;
    real v;
    real depth;
  } tb_hit_t;

  // What one lane should produce for one pixel and layer. The first of the
  // accepted premultiplied values is the nominal one, at the level of the
  // LOD's ceiling and inside or outside as the hit lies.
  typedef struct {
    bit  listed;
    bit  maybe;
    bit  in_rect;
    bit  near_edge;
    bit  varies;
    int  level;
    real lambda;
    real u;
    real v;
    int  values;
    real rgba[LANE_VALUES][4];
  } tb_lane_expect_t;

  // ---------------------------------------------------------------------------
  // FP32 conversion
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] real_to_fp32(input real value);
    logic [63:0] bits;
    logic        sign;
    int          exponent;
    logic [24:0] mantissa;
    logic        guard;
    logic        sticky;
    bits = $realtobits(value);
    sign = bits[63];
    if (bits[62:52] == 11'h7FF) begin
      return {sign, 8'hFF, (bits[51:0] != 0) ? 23'h40_0000 : 23'h0};
    end
    if (bits[62:52] == 11'h000) begin
      return {sign, 31'h0};
    end
    exponent = int'(bits[62:52]) - 1023 + 127;
    mantissa = {2'b01, bits[51:29]};
    guard = bits[28];
    sticky = |bits[27:0];
    if (guard && (sticky || mantissa[0])) begin
      mantissa = mantissa + 25'd1;
    end
    if (mantissa[24]) begin
      mantissa = mantissa >> 1;
      exponent = exponent + 1;
    end
    if (exponent >= 255) begin
      return {sign, 8'hFF, 23'h0};
    end
    if (exponent <= 0) begin
      return {sign, 31'h0};
    end
    return {sign, 8'(exponent), mantissa[22:0]};
  endfunction

  function automatic real fp32_to_real(input logic [31:0] word);
    logic [63:0] bits;
    if (word[30:23] == 8'h00) begin
      return 0.0;
    end
    if (word[30:23] == 8'hFF) begin
      bits = {word[31], 11'h7FF, word[22:0], 29'h0};
      return $bitstoreal(bits);
    end
    bits = {word[31], 11'(int'(word[30:23]) - 127 + 1023), word[22:0], 29'h0};
    return $bitstoreal(bits);
  endfunction

  function automatic real round_fp32(input real value);
    return fp32_to_real(real_to_fp32(value));
  endfunction

  function automatic bit is_finite(input real value);
    return (value == value) && (value < 1.0e300) && (value > -1.0e300);
  endfunction

  function automatic real fabs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real fmin(input real a, input real b);
    return (a < b) ? a : b;
  endfunction

  function automatic real fmax(input real a, input real b);
    return (a > b) ? a : b;
  endfunction

  function automatic real log2(input real value);
    return $ln(value) / $ln(2.0);
  endfunction

  // Largest difference of the three 10-bit channels
  function automatic int pixel_error(input logic [29:0] a, input logic [29:0] b);
    int worst, d;
    worst = 0;
    for (int k = 0; k < 3; k++) begin
      d = int'(a[10*k+:10]) - int'(b[10*k+:10]);
      if (d < 0) d = -d;
      if (d > worst) worst = d;
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // Poses and affine transforms
  // ---------------------------------------------------------------------------
  function automatic tb_pose_t pose_identity();
    tb_pose_t pose;
    pose.x = '{0.0, 0.0, 0.0, 1.0};
    pose.p = '{0.0, 0.0, 0.0};
    return pose;
  endfunction

  // Rotation about a unit axis, then the position, all rounded to FP32
  function automatic tb_pose_t pose_axis_angle(input real ax, input real ay, input real az,
                                               input real angle, input real px, input real py,
                                               input real pz);
    tb_pose_t pose;
    real      norm;
    real      half;
    norm = $sqrt(ax * ax + ay * ay + az * az);
    if (norm == 0.0) begin
      ax   = 0.0;
      ay   = 1.0;
      az   = 0.0;
      norm = 1.0;
    end
    half = angle / 2.0;
    pose.x[0] = round_fp32(ax / norm * $sin(half));
    pose.x[1] = round_fp32(ay / norm * $sin(half));
    pose.x[2] = round_fp32(az / norm * $sin(half));
    pose.x[3] = round_fp32($cos(half));
    pose.p[0] = round_fp32(px);
    pose.p[1] = round_fp32(py);
    pose.p[2] = round_fp32(pz);
    return pose;
  endfunction

  function automatic tb_pose_t quat_mul(input tb_pose_t a, input tb_pose_t b);
    tb_pose_t result;
    result.x[3] = a.x[3] * b.x[3] - a.x[0] * b.x[0] - a.x[1] * b.x[1] - a.x[2] * b.x[2];
    result.x[0] = a.x[3] * b.x[0] + a.x[0] * b.x[3] + a.x[1] * b.x[2] - a.x[2] * b.x[1];
    result.x[1] = a.x[3] * b.x[1] - a.x[0] * b.x[2] + a.x[1] * b.x[3] + a.x[2] * b.x[0];
    result.x[2] = a.x[3] * b.x[2] + a.x[0] * b.x[1] - a.x[1] * b.x[0] + a.x[2] * b.x[3];
    result.p = a.p;
    return result;
  endfunction

  // Layer facing the eye at a distance, turned by yaw and pitch, then tilted
  function automatic tb_pose_t pose_facing(input real distance, input real yaw_degrees,
                                           input real pitch_degrees, input real tilt_x_degrees,
                                           input real tilt_y_degrees, input real roll_degrees);
    tb_pose_t aim, tilt, pose;
    tb_mat_t m;
    real px, py, pz;
    aim = quat_mul(
        pose_axis_angle(
            0.0, 1.0, 0.0, -yaw_degrees * PI / 180.0, 0.0, 0.0, 0.0
        ),
        pose_axis_angle(
            1.0, 0.0, 0.0, pitch_degrees * PI / 180.0, 0.0, 0.0, 0.0)
    );
    tilt = quat_mul(
        pose_axis_angle(
            1.0, 0.0, 0.0, tilt_x_degrees * PI / 180.0, 0.0, 0.0, 0.0
        ),
        pose_axis_angle(
            0.0, 1.0, 0.0, tilt_y_degrees * PI / 180.0, 0.0, 0.0, 0.0)
    );
    tilt = quat_mul(tilt, pose_axis_angle(0.0, 0.0, 1.0, roll_degrees * PI / 180.0, 0.0, 0.0, 0.0));
    pose = quat_mul(aim, tilt);
    m = mat_from_pose(aim);
    mat_point(m, 0.0, 0.0, -distance, px, py, pz);
    for (int k = 0; k < 4; k++) pose.x[k] = round_fp32(pose.x[k]);
    pose.p[0] = round_fp32(px);
    pose.p[1] = round_fp32(py);
    pose.p[2] = round_fp32(pz);
    return pose;
  endfunction

  function automatic slv_pose_t pose_to_bits(input tb_pose_t pose);
    slv_pose_t bits;
    bits.orientation.x = real_to_fp32(pose.x[0]);
    bits.orientation.y = real_to_fp32(pose.x[1]);
    bits.orientation.z = real_to_fp32(pose.x[2]);
    bits.orientation.w = real_to_fp32(pose.x[3]);
    bits.position.x = real_to_fp32(pose.p[0]);
    bits.position.y = real_to_fp32(pose.p[1]);
    bits.position.z = real_to_fp32(pose.p[2]);
    return bits;
  endfunction

  function automatic tb_pose_t pose_from_bits(input slv_pose_t bits);
    tb_pose_t pose;
    pose.x[0] = fp32_to_real(bits.orientation.x);
    pose.x[1] = fp32_to_real(bits.orientation.y);
    pose.x[2] = fp32_to_real(bits.orientation.z);
    pose.x[3] = fp32_to_real(bits.orientation.w);
    pose.p[0] = fp32_to_real(bits.position.x);
    pose.p[1] = fp32_to_real(bits.position.y);
    pose.p[2] = fp32_to_real(bits.position.z);
    return pose;
  endfunction

  function automatic tb_mat_t mat_identity();
    tb_mat_t m;
    foreach (m.e[r, c]) m.e[r][c] = (r == c) ? 1.0 : 0.0;
    return m;
  endfunction

  // Pose of A in B as the map from A's space into B's
  function automatic tb_mat_t mat_from_pose(input tb_pose_t pose);
    tb_mat_t m;
    real x, y, z, w;
    x = pose.x[0];
    y = pose.x[1];
    z = pose.x[2];
    w = pose.x[3];
    m.e[0][0] = 1.0 - 2.0 * (y * y + z * z);
    m.e[0][1] = 2.0 * (x * y - z * w);
    m.e[0][2] = 2.0 * (x * z + y * w);
    m.e[1][0] = 2.0 * (x * y + z * w);
    m.e[1][1] = 1.0 - 2.0 * (x * x + z * z);
    m.e[1][2] = 2.0 * (y * z - x * w);
    m.e[2][0] = 2.0 * (x * z - y * w);
    m.e[2][1] = 2.0 * (y * z + x * w);
    m.e[2][2] = 1.0 - 2.0 * (x * x + y * y);
    m.e[0][3] = pose.p[0];
    m.e[1][3] = pose.p[1];
    m.e[2][3] = pose.p[2];
    return m;
  endfunction

  function automatic tb_mat_t mat_mul(input tb_mat_t a, input tb_mat_t b);
    tb_mat_t m;
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 4; c++) begin
        m.e[r][c] = a.e[r][0] * b.e[0][c] + a.e[r][1] * b.e[1][c] + a.e[r][2] * b.e[2][c];
        if (c == 3) m.e[r][c] += a.e[r][3];
      end
    end
    return m;
  endfunction

  // Inverse of a rotation and translation
  function automatic tb_mat_t mat_rigid_inverse(input tb_mat_t a);
    tb_mat_t m;
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 3; c++) m.e[r][c] = a.e[c][r];
    end
    for (int r = 0; r < 3; r++) begin
      m.e[r][3] = -(m.e[r][0] * a.e[0][3] + m.e[r][1] * a.e[1][3] + m.e[r][2] * a.e[2][3]);
    end
    return m;
  endfunction

  function automatic void mat_point(input tb_mat_t m, input real x, input real y, input real z,
                                    output real ox, output real oy, output real oz);
    ox = m.e[0][0] * x + m.e[0][1] * y + m.e[0][2] * z + m.e[0][3];
    oy = m.e[1][0] * x + m.e[1][1] * y + m.e[1][2] * z + m.e[1][3];
    oz = m.e[2][0] * x + m.e[2][1] * y + m.e[2][2] * z + m.e[2][3];
  endfunction

  function automatic void mat_direction(input tb_mat_t m, input real x, input real y, input real z,
                                        output real ox, output real oy, output real oz);
    ox = m.e[0][0] * x + m.e[0][1] * y + m.e[0][2] * z;
    oy = m.e[1][0] * x + m.e[1][1] * y + m.e[1][2] * z;
    oz = m.e[2][0] * x + m.e[2][1] * y + m.e[2][2] * z;
  endfunction

  // ---------------------------------------------------------------------------
  // Texture layout
  // ---------------------------------------------------------------------------
  function automatic int level_width(input int w0, input int level);
    return ((w0 >> level) > 0) ? (w0 >> level) : 1;
  endfunction

  function automatic longint unsigned level_line_offset(input int w0, input int h0,
                                                        input int level);
    longint unsigned offset = 0;
    for (int l = 0; l < level; l++) begin
      offset += longint'((level_width(w0, l) + 7) / 8) * longint'((level_width(h0, l) + 3) / 4);
    end
    return offset;
  endfunction

  function automatic longint unsigned texel_address(input longint unsigned base, input int w0,
                                                    input int h0, input int level, input int x,
                                                    input int y);
    longint unsigned line;
    int              tiles_per_row;
    tiles_per_row = (level_width(w0, level) + 7) / 8;
    line = base / 128 + level_line_offset(w0, h0, level) + longint'(y / 4) * tiles_per_row +
        longint'(x / 8);
    return line * 128 + longint'(32 * (y % 4) + 4 * (x % 8));
  endfunction

  function automatic int texture_lines(input int w0, input int h0, input int levels);
    return int'(level_line_offset(w0, h0, levels));
  endfunction

  // Smooth ramps with a small hash on top, and a strong step per level so
  // that a wrong texel or level shows without making the filter sensitive
  // to the last fraction bit.
  function automatic int triangle(input int t);
    int m;
    m = t % 128;
    if (m < 0) m += 128;
    return (m < 64) ? m : 128 - m;
  endfunction

  function automatic int unsigned texel_hash(input int seed, input int level, input int x,
                                             input int y);
    int unsigned h;
    h = 32'h9E37_79B9 * (seed + 1);
    h = h ^ (x * 32'h85EB_CA6B);
    h = (h << 13) | (h >> 19);
    h = h ^ (y * 32'hC2B2_AE35);
    h = h ^ (level * 32'h27D4_EB2F);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    return h;
  endfunction

  function automatic logic [31:0] texel_pattern(input int seed, input int format, input int level,
                                                input int x, input int y);
    int unsigned h;
    int red, green, blue, alpha;
    h = texel_hash(seed, level, x, y);
    red = 40 + 2 * triangle(x + 11 * level + 3 * seed) + int'(h & 7);
    green = 40 + 2 * triangle(y + 23 * level + 5 * seed) + int'((h >> 3) & 7);
    blue = 24 + 24 * (level % 9) + int'((h >> 6) & 15);
    alpha = 120 + 2 * triangle(x + y + 7 * seed) + int'((h >> 10) & 3);
    if (format == FMT_RGB10A2) begin
      return {
        2'(1 + triangle(x + y + seed) / 22),
        10'(blue * 4 + int'((h >> 12) & 3)),
        10'(green * 4 + int'((h >> 14) & 3)),
        10'(red * 4 + int'((h >> 16) & 3))
      };
    end
    return {8'(alpha), 8'(blue), 8'(green), 8'(red)};
  endfunction

  // ---------------------------------------------------------------------------
  // Sparse memory shared by the AXI slave and the model
  // ---------------------------------------------------------------------------
  class slv_tb_memory;
    bit [255:0] beat[longint unsigned];

    function void clear();
      beat.delete();
    endfunction

    function void write_word(input longint unsigned address, input logic [31:0] word);
      longint unsigned         index;
      bit              [255:0] data;
      index = address >> 5;
      data = beat.exists(index) ? beat[index] : UNWRITTEN_BEAT;
      data[32*((address>>2)&7)+:32] = word;
      beat[index] = data;
    endfunction

    function logic [31:0] read_word(input longint unsigned address);
      longint unsigned         index;
      bit              [255:0] data;
      index = address >> 5;
      data  = beat.exists(index) ? beat[index] : UNWRITTEN_BEAT;
      return data[32*((address>>2)&7)+:32];
    endfunction

    function bit [255:0] read_beat(input longint unsigned address);
      longint unsigned index;
      index = address >> 5;
      return beat.exists(index) ? beat[index] : UNWRITTEN_BEAT;
    endfunction

    // Whole mip chain in the tiled layout
    function void write_texture(input longint unsigned base, input int w0, input int h0,
                                input int levels, input int seed, input int format);
      for (int level = 0; level < levels; level++) begin
        for (int y = 0; y < level_width(h0, level); y++) begin
          for (int x = 0; x < level_width(w0, level); x++) begin
            write_word(texel_address(base, w0, h0, level, x, y), texel_pattern(
                       seed, format, level, x, y));
          end
        end
      end
    endfunction

    // Tangent pairs of a lens with radial distortion, centred per eye. The
    // eye's cant, a turn about y, is folded into each ray before its
    // tangent pair is stored. The rows can be a window of a taller display,
    // starting at first_row of full_height rows.
    function void write_grid(input longint unsigned base, input int width, input int height,
                             input real half_fov_degrees, input real centre_x, input real k1,
                             input real k2, input real cant = 0.0, input int first_row = 0,
                             input int full_height = 0);
      int points;
      int rows;
      int pitch;
      int lens_height;
      real nx, ny, r2, scale, tan_half, x, y, depth;
      points = width / 32 + 1;
      rows = height / 32 + 1;
      pitch = 128 * ((points + 15) / 16);
      lens_height = (full_height > 0) ? full_height : height;
      tan_half = $tan(half_fov_degrees * PI / 180.0);
      for (int j = 0; j < rows; j++) begin
        for (int i = 0; i < points; i++) begin
          nx = 2.0 * (32.0 * i) / width - 1.0 - centre_x;
          ny = 1.0 - 2.0 * (32.0 * j + first_row) / lens_height;
          r2 = nx * nx + ny * ny;
          scale = tan_half * (1.0 + k1 * r2 + k2 * r2 * r2);

          // Ray (x, y, -1) turned about y, then divided back to z = -1
          x = nx * scale;
          y = ny * scale;
          depth = $sin(cant) * x + $cos(cant);
          write_word(base + j * pitch + 8 * i, real_to_fp32(($cos(cant) * x - $sin(cant)) / depth));
          write_word(base + j * pitch + 8 * i + 4, real_to_fp32(y / depth));
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Decoded configuration of one frame
  // ---------------------------------------------------------------------------
  class slv_tb_cfg;
    logic            [31:0] image       [  REG_WORDS];
    int                     width;
    int                     height;
    int                     v_total;
    int                     lead_lines;
    int                     lead_cycles;
    int                     pose_window;
    logic            [29:0] background;
    longint unsigned        grid_base   [          2];
    real                    eye_position[          2] [3];
    tb_layer_t              layer       [LAYER_LIMIT];

    function void decode(input logic [31:0] source[REG_WORDS], input int max_layers);
      int word;
      image = source;
      width = int'(image[REG_DISPLAY_SIZE/4][11:0]);
      height = int'(image[REG_DISPLAY_SIZE/4][27:16]);
      v_total = int'(image[REG_V_TOTAL/4][11:0]);
      lead_lines = int'(image[REG_LEAD_LINES/4][7:0]);
      lead_cycles = int'(image[REG_LEAD_CYCLES/4][15:0]);
      pose_window = int'(image[REG_POSE_WINDOW/4][15:0]);
      background = image[REG_BACKGROUND/4][29:0];
      grid_base[0] = {
        image[REG_GRID_BASE_LEFT_HI/4][7:0], image[REG_GRID_BASE_LEFT_LO/4][31:7], 7'h0
      };
      grid_base[1] = {
        image[REG_GRID_BASE_RIGHT_HI/4][7:0], image[REG_GRID_BASE_RIGHT_LO/4][31:7], 7'h0
      };
      for (int e = 0; e < 2; e++) begin
        word = ((e == 0) ? REG_EYE_POSITION_LEFT : REG_EYE_POSITION_RIGHT) / 4;
        for (int k = 0; k < 3; k++) eye_position[e][k] = fp32_to_real(image[word+k]);
      end
      for (int n = 0; n < LAYER_LIMIT; n++) begin
        word = (REG_LAYER_BASE + LAYER_STRIDE * n) / 4;
        layer[n].enable = (n < max_layers) && image[word][0];
        layer[n].cylinder = image[word][1];
        layer[n].head_locked = image[word][2];
        layer[n].eye_mask = image[word][4:3];
        layer[n].straight_alpha = image[word][5];
        layer[n].use_alpha = image[word][6];
        layer[n].format = (image[word][9:8] == 2'd3) ? 0 : int'(image[word][9:8]);
        layer[n].levels = (image[word][19:16] == 0) ? 1 :
            (image[word][19:16] > 13) ? 13 : int'(image[word][19:16]);
        layer[n].lod_bias = real'($signed(image[word][31:24])) / 16.0;
        for (int k = 0; k < 4; k++) layer[n].pose.x[k] = fp32_to_real(image[word+1+k]);
        for (int k = 0; k < 3; k++) layer[n].pose.p[k] = fp32_to_real(image[word+5+k]);
        layer[n].size_a = fp32_to_real(image[word+8]);
        layer[n].size_b = fp32_to_real(image[word+9]);
        layer[n].size_c = fp32_to_real(image[word+10]);
        layer[n].tex_base = {image[word+12][7:0], image[word+11][31:7], 7'h0};
        layer[n].w0 = int'(image[word+13][12:0]);
        layer[n].h0 = int'(image[word+13][28:16]);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Expected values of one row pair of one eye
  // ---------------------------------------------------------------------------
  class slv_tb_rowpair;
    int                     frame;
    int                     eye;
    int                     row;
    int                     width;
    logic            [29:0] pixel       [];
    logic            [29:0] alt_pixel   [$ ];
    int                     first       [];
    int                     alternatives[];
    bit                     ambiguous   [];
    tb_lane_expect_t        lane        [];

    function new(input int frame_number, input int eye_index, input int top_row,
                 input int display_width);
      frame = frame_number;
      eye = eye_index;
      row = top_row;
      width = display_width;
      pixel = new[2 * display_width];
      first = new[2 * display_width];
      alternatives = new[2 * display_width];
      ambiguous = new[2 * display_width];
      lane = new[2 * display_width * LAYER_LIMIT];
    endfunction

    // Accepted pixel closest to a produced one, and its channel error
    function int closest(input int index, input logic [29:0] data, output logic [29:0] nearest);
      int best, error;
      best = pixel_error(data, pixel[index]);
      nearest = pixel[index];
      for (int k = 1; k < alternatives[index]; k++) begin
        error = pixel_error(data, alt_pixel[first[index]+k]);
        if (error < best) begin
          best = error;
          nearest = alt_pixel[first[index]+k];
        end
      end
      return best;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class slv_tb_model;
    slv_tb_memory                   memory;
    int                             max_layers;

    // Binning result of one cell_index, and of every binned cell_index.
    // A layer that the binner may keep or drop, because a layer above it
    // lies in the listing band that the specification leaves open, is
    // marked as maybe kept.
    bit                             cell_keep            [LAYER_LIMIT];
    bit                             cell_maybe           [LAYER_LIMIT];
    int                             cell_drop_min;
    int                             cell_drop_max;
    logic         [LAYER_LIMIT-1:0] keep_cache[longint];
    logic         [LAYER_LIMIT-1:0] maybe_cache[longint];

    function new(input slv_tb_memory shared_memory, input int layers);
      memory = shared_memory;
      max_layers = layers;
    endfunction

    // Grid point (i, j) of one eye
    function void grid_point(input slv_tb_cfg cfg, input int eye, input int i, input int j,
                             output real x, output real y);
      int              points;
      longint unsigned address;
      points = cfg.width / 32 + 1;
      address = cfg.grid_base[eye] + j * (128 * ((points + 15) / 16)) + 8 * i;
      x = fp32_to_real(memory.read_word(address));
      y = fp32_to_real(memory.read_word(address + 4));
    endfunction

    // Ray at a display position given in pixels, from the cell_index's corners
    function void ray_at(input slv_tb_cfg cfg, input int eye, input int i, input int j,
                         input real a, input real b, output real x, output real y);
      real x00, y00, x10, y10, x01, y01, x11, y11;
      grid_point(cfg, eye, i, j, x00, y00);
      grid_point(cfg, eye, i + 1, j, x10, y10);
      grid_point(cfg, eye, i, j + 1, x01, y01);
      grid_point(cfg, eye, i + 1, j + 1, x11, y11);
      x = (1.0 - a) * (1.0 - b) * x00 + a * (1.0 - b) * x10 + (1.0 - a) * b * x01 + a * b * x11;
      y = (1.0 - a) * (1.0 - b) * y00 + a * (1.0 - b) * y10 + (1.0 - a) * b * y01 + a * b * y11;
    endfunction

    function void pixel_ray(input slv_tb_cfg cfg, input int eye, input int c, input int r,
                            output real x, output real y);
      ray_at(cfg, eye, c / 32, r / 32, (c % 32 + 0.5) / 32.0, (r % 32 + 0.5) / 32.0, x, y);
    endfunction

    // Layer (unscaled) from eye, eye space having the head's axes
    function tb_mat_t layer_from_eye(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                                     input int n);
      tb_pose_t eye_offset;
      tb_mat_t  m;
      eye_offset = pose_identity();
      for (int k = 0; k < 3; k++) eye_offset.p[k] = cfg.eye_position[eye][k];
      m = mat_from_pose(eye_offset);
      if (!cfg.layer[n].head_locked) m = mat_mul(mat_from_pose(head), m);
      return mat_mul(mat_rigid_inverse(mat_from_pose(cfg.layer[n].pose)), m);
    endfunction

    // The fixed scaling of each layer type
    function tb_mat_t layer_scale(input tb_layer_t layer);
      tb_mat_t m;
      foreach (m.e[r, c]) m.e[r][c] = 0.0;
      if (!layer.cylinder) begin
        m.e[0][0] = layer.w0 / layer.size_a;
        m.e[0][3] = layer.w0 / 2.0;
        m.e[1][1] = -layer.h0 / layer.size_b;
        m.e[1][3] = layer.h0 / 2.0;
        m.e[2][2] = 1.0;
      end else begin
        m.e[0][0] = 1.0 / layer.size_a;
        m.e[1][1] = -layer.h0 * layer.size_c / (layer.size_a * layer.size_b);
        m.e[1][3] = layer.h0 / 2.0;
        m.e[2][2] = 1.0 / layer.size_a;
      end
      return m;
    endfunction

    function tb_mat_t transform(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                                input int n);
      return mat_mul(layer_scale(cfg.layer[n]), layer_from_eye(cfg, head, eye, n));
    endfunction

    function bit visible(input slv_tb_cfg cfg, input int eye, input int n);
      return cfg.layer[n].enable && cfg.layer[n].eye_mask[eye];
    endfunction

    // Ray against one layer in its scaled space
    function tb_hit_t ray_hit(input tb_layer_t layer, input tb_mat_t m, input real x, input real y);
      tb_hit_t hit;
      real ox, oy, oz, dx, dy, dz, t, qa, qb, qc, disc, root, t1, t2, tc, px, pz, phi, u, v;
      hit.point = 0;
      hit.in_rect = 0;
      hit.near_edge = 0;
      hit.surface = 0;
      hit.u = 0.0;
      hit.v = 0.0;
      hit.depth = 0.0;
      mat_point(m, 0.0, 0.0, 0.0, ox, oy, oz);
      mat_direction(m, x, y, -1.0, dx, dy, dz);
      if (!layer.cylinder) begin
        if (dz == 0.0) return hit;
        t = -oz / dz;
        if (!(t > 0.0) || !is_finite(t)) return hit;
        hit.point = 1;
        hit.u = ox + t * dx;
        hit.v = oy + t * dy;
        hit.depth = t;
        hit.in_rect = (hit.u >= 0.0) && (hit.u < layer.w0) && (hit.v >= 0.0) && (hit.v < layer.h0);
        hit.near_edge = (fabs(hit.u) < EDGE_SLACK) || (fabs(hit.u - layer.w0) < EDGE_SLACK) ||
            (fabs(hit.v) < EDGE_SLACK) || (fabs(hit.v - layer.h0) < EDGE_SLACK);
        return hit;
      end
      qa   = dx * dx + dz * dz;
      qb   = 2.0 * (ox * dx + oz * dz);
      qc   = ox * ox + oz * oz - 1.0;
      disc = qb * qb - 4.0 * qa * qc;
      if (qa == 0.0 || disc < 0.0) return hit;
      root = $sqrt(disc);
      if (qb >= 0.0) begin
        t1 = (-qb - root) / (2.0 * qa);
        t2 = (2.0 * qc) / (-qb - root);
      end else begin
        t1 = (2.0 * qc) / (-qb + root);
        t2 = (-qb + root) / (2.0 * qa);
      end
      if (t1 > t2) begin
        tc = t1;
        t1 = t2;
        t2 = tc;
      end
      for (int s = 0; s < 2; s++) begin
        tc = (s == 0) ? t1 : t2;
        if (!(tc > 0.0) || !is_finite(tc)) continue;
        px  = ox + tc * dx;
        pz  = oz + tc * dz;
        phi = $atan2(px, -pz);
        u   = layer.w0 * (phi / layer.size_b + 0.5);
        v   = oy + tc * dy;
        if (!hit.point) begin
          hit.point = 1;
          hit.surface = s;
          hit.u = u;
          hit.v = v;
          hit.depth = tc;
        end
        if ((u >= 0.0) && (u < layer.w0) && (v >= 0.0) && (v < layer.h0)) begin
          hit.in_rect = 1;
          hit.surface = s;
          hit.u = u;
          hit.v = v;
          hit.depth = tc;
          hit.near_edge = (fabs(u) < EDGE_SLACK) || (fabs(u - layer.w0) < EDGE_SLACK) ||
              (fabs(v) < EDGE_SLACK) || (fabs(v - layer.h0) < EDGE_SLACK);
          return hit;
        end
      end
      return hit;
    endfunction

    // Level-0 LOD of each pixel of a 2 x 2 quad
    function void quad_lambda(input tb_layer_t layer, input tb_hit_t hit[4], output real lambda[4],
                              output bit has_length[4]);
      real length[2];
      bit  found [2];
      real du, dv, period, d;
      int pair[4][2];
      pair   = '{'{0, 1}, '{2, 3}, '{0, 2}, '{1, 3}};
      period = layer.cylinder ? layer.w0 * 2.0 * PI / layer.size_b : 0.0;
      for (int s = 0; s < 2; s++) begin
        length[s] = 0.0;
        found[s]  = 0;
        // x derivative first, then y
        for (int axis = 0; axis < 2; axis++) begin
          for (int k = 0; k < 2; k++) begin
            int p0, p1;
            p0 = pair[2*axis+k][0];
            p1 = pair[2*axis+k][1];
            if (hit[p0].point && hit[p1].point && hit[p0].surface == s && hit[p1].surface == s)
            begin
              du = hit[p1].u - hit[p0].u;
              dv = hit[p1].v - hit[p0].v;
              if (layer.cylinder) begin
                while (du > period / 2.0) du -= period;
                while (du <= -period / 2.0) du += period;
              end
              d = $sqrt(du * du + dv * dv);
              if (d > length[s]) length[s] = d;
              found[s] = 1;
              break;
            end
          end
        end
      end
      if (!found[0] && found[1]) length[0] = length[1];
      if (!found[1] && found[0]) length[1] = length[0];
      for (int p = 0; p < 4; p++) begin
        d = length[hit[p].surface];
        has_length[p] = (d > 0.0);
        lambda[p] = (d > 0.0) ? log2(d) + layer.lod_bias : -100.0;
      end
    endfunction

    function int level_of(input tb_layer_t layer, input real lambda);
      int level;
      if (lambda <= -100.0) return 0;
      level = int'($ceil(lambda));
      if (level < 0) level = 0;
      if (level > layer.levels - 1) level = layer.levels - 1;
      return level;
    endfunction

    // The other level that an LOD within 1/8 of a level boundary allows, or -1
    function int other_level(input tb_layer_t layer, input real lambda);
      int boundary;
      int level;
      if (lambda <= -100.0 || fabs(lambda - $floor(lambda + 0.5)) >= LEVEL_SLACK) return -1;
      boundary = int'($floor(lambda + 0.5));
      level = level_of(layer, boundary);
      if (level == level_of(layer, lambda)) level = level_of(layer, boundary + 1);
      return level;
    endfunction

    // Texel position of the footprint, fixed point with TEXEL_FRACTION_BITS
    function void footprint(input tb_layer_t layer, input int level, input real u, input real v,
                            output int x, output int y, output int fx, output int fy);
      longint fixed_x, fixed_y;
      int wl, hl;
      wl = level_width(layer.w0, level);
      hl = level_width(layer.h0, level);
      fixed_x = longint'($floor((u / (2.0 ** level) - 0.5) * TEXEL_ONE + 0.5));
      fixed_y = longint'($floor((v / (2.0 ** level) - 0.5) * TEXEL_ONE + 0.5));
      x = int'(fixed_x >>> TEXEL_FRACTION_BITS);
      fx = int'(fixed_x & ((1 << TEXEL_FRACTION_BITS) - 1));
      y = int'(fixed_y >>> TEXEL_FRACTION_BITS);
      fy = int'(fixed_y & ((1 << TEXEL_FRACTION_BITS) - 1));
      if (x < 0) begin
        x  = 0;
        fx = 0;
      end
      if (x >= wl - 1) begin
        x  = wl - 1;
        fx = 0;
      end
      if (y < 0) begin
        y  = 0;
        fy = 0;
      end
      if (y >= hl - 1) begin
        y  = hl - 1;
        fy = 0;
      end
    endfunction

    function real srgb_decode(input int code);
      real c;
      c = code / 255.0;
      return (c <= 0.04045) ? c / 12.92 : $pow((c + 0.055) / 1.055, 2.4);
    endfunction

    // Premultiplied linear texel
    function void decode_texel(input tb_layer_t layer, input logic [31:0] word,
                               output real rgba[4]);
      case (layer.format)
        FMT_RGB10A2: begin
          rgba[0] = word[9:0] / 1023.0;
          rgba[1] = word[19:10] / 1023.0;
          rgba[2] = word[29:20] / 1023.0;
          rgba[3] = word[31:30] / 3.0;
        end
        FMT_RGBA8_SRGB: begin
          rgba[0] = srgb_decode(int'(word[7:0]));
          rgba[1] = srgb_decode(int'(word[15:8]));
          rgba[2] = srgb_decode(int'(word[23:16]));
          rgba[3] = word[31:24] / 255.0;
        end
        default: begin
          rgba[0] = word[7:0] / 255.0;
          rgba[1] = word[15:8] / 255.0;
          rgba[2] = word[23:16] / 255.0;
          rgba[3] = word[31:24] / 255.0;
        end
      endcase
      if (!layer.use_alpha) rgba[3] = 1.0;
      if (layer.straight_alpha) begin
        for (int k = 0; k < 3; k++) rgba[k] = rgba[k] * rgba[3];
      end
    endfunction

    function void sample (input tb_layer_t layer, input int level, input real u, input real v,
                          output real rgba[4]);
      int x, y, fx, fy;
      real wx, wy, weight, texel[4];
      footprint(layer, level, u, v, x, y, fx, fy);
      wx   = fx / TEXEL_ONE;
      wy   = fy / TEXEL_ONE;
      rgba = '{0.0, 0.0, 0.0, 0.0};
      for (int k = 0; k < 4; k++) begin
        weight = ((k % 2) ? wx : 1.0 - wx) * ((k / 2) ? wy : 1.0 - wy);
        if (weight == 0.0) continue;
        decode_texel(layer, memory.read_word(
                     texel_address(layer.tex_base, layer.w0, layer.h0, level, x + k % 2, y + k / 2)
                     ), texel);
        for (int c = 0; c < 4; c++) rgba[c] += weight * texel[c];
      end
      for (int c = 0; c < 4; c++) rgba[c] = $floor(rgba[c] * 65535.0 + 0.5) / 65535.0;
    endfunction

    // Append a value unless the lane already accepts it
    function void accept(inout tb_lane_expect_t wanted, input real rgba[4]);
      for (int k = 0; k < wanted.values; k++) begin
        if (wanted.rgba[k] == rgba) return;
      end
      wanted.rgba[wanted.values] = rgba;
      wanted.values++;
    endfunction

    // Every value that a lane may give for one hit. Near a level boundary
    // both levels are sampled, and near an edge the hit counts as inside and
    // as missed, so a hit near both gives up to three values.
    function void lane_values(input tb_layer_t layer, input tb_hit_t hit, input real lambda,
                              inout tb_lane_expect_t wanted);
      real rgba  [4];
      real none  [4];
      int  other;
      none = '{0.0, 0.0, 0.0, 0.0};
      wanted.in_rect = hit.in_rect;
      wanted.near_edge = hit.near_edge;
      wanted.lambda = lambda;
      wanted.u = hit.u;
      wanted.v = hit.v;
      wanted.level = level_of(layer, lambda);
      wanted.values = 1;
      wanted.rgba[0] = none;
      wanted.varies = 0;
      if (!hit.point || !(hit.in_rect || hit.near_edge)) return;
      other = other_level(layer, lambda);
      wanted.varies = hit.near_edge || (other >= 0);

      sample (layer, wanted.level, hit.u, hit.v, rgba);
      if (hit.in_rect) wanted.rgba[0] = rgba;
      else accept(wanted, rgba);
      if (other >= 0) begin
        sample (layer, other, hit.u, hit.v, rgba);
        accept(wanted, rgba);
      end
      if (hit.in_rect && hit.near_edge) accept(wanted, none);
    endfunction

    // -------------------------------------------------------------------------
    // Binning
    // -------------------------------------------------------------------------
    // Quad rectangle clipped to the near plane and projected to tangents
    function int project_quad(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                              input int n, output real px[8], output real py[8]);
      tb_mat_t eye_from_layer;
      real cx[4], cy[4], cz[4], hw, hh, t, ix, iy, iz;
      int count, next;
      bit inside_a, inside_b;
      eye_from_layer = mat_rigid_inverse(layer_from_eye(cfg, head, eye, n));
      hw = cfg.layer[n].size_a / 2.0;
      hh = cfg.layer[n].size_b / 2.0;
      mat_point(eye_from_layer, -hw, hh, 0.0, cx[0], cy[0], cz[0]);
      mat_point(eye_from_layer, hw, hh, 0.0, cx[1], cy[1], cz[1]);
      mat_point(eye_from_layer, hw, -hh, 0.0, cx[2], cy[2], cz[2]);
      mat_point(eye_from_layer, -hw, -hh, 0.0, cx[3], cy[3], cz[3]);
      count = 0;
      for (int k = 0; k < 4; k++) begin
        next = (k + 1) % 4;
        inside_a = cz[k] <= -NEAR_PLANE;
        inside_b = cz[next] <= -NEAR_PLANE;
        if (inside_a) begin
          px[count] = cx[k] / -cz[k];
          py[count] = cy[k] / -cz[k];
          count++;
        end
        if (inside_a != inside_b) begin
          t = (-NEAR_PLANE - cz[k]) / (cz[next] - cz[k]);
          ix = cx[k] + t * (cx[next] - cx[k]);
          iy = cy[k] + t * (cy[next] - cy[k]);
          iz = -NEAR_PLANE;
          px[count] = ix / -iz;
          py[count] = iy / -iz;
          count++;
        end
      end
      return count;
    endfunction

    // Largest separating distance between a convex polygon and a box
    function real separation(input real px[8], input real py[8], input int count, input real x0,
                             input real x1, input real y0, input real y1);
      real best, lo, hi, blo, bhi, nx, ny, len, p, gap;
      real bx[4], by[4];
      bx = '{x0, x1, x1, x0};
      by = '{y0, y0, y1, y1};
      lo = px[0];
      hi = px[0];
      for (int k = 1; k < count; k++) begin
        lo = fmin(lo, px[k]);
        hi = fmax(hi, px[k]);
      end
      best = fmax(lo - x1, x0 - hi);
      lo   = py[0];
      hi   = py[0];
      for (int k = 1; k < count; k++) begin
        lo = fmin(lo, py[k]);
        hi = fmax(hi, py[k]);
      end
      best = fmax(best, fmax(lo - y1, y0 - hi));
      for (int k = 0; k < count; k++) begin
        nx  = -(py[(k+1)%count] - py[k]);
        ny  = px[(k+1)%count] - px[k];
        len = $sqrt(nx * nx + ny * ny);
        if (len == 0.0) continue;
        nx /= len;
        ny /= len;
        lo = px[0] * nx + py[0] * ny;
        hi = lo;
        for (int m = 1; m < count; m++) begin
          p  = px[m] * nx + py[m] * ny;
          lo = fmin(lo, p);
          hi = fmax(hi, p);
        end
        blo = bx[0] * nx + by[0] * ny;
        bhi = blo;
        for (int m = 1; m < 4; m++) begin
          p   = bx[m] * nx + by[m] * ny;
          blo = fmin(blo, p);
          bhi = fmax(bhi, p);
        end
        gap  = fmax(lo - bhi, blo - hi);
        best = fmax(best, gap);
      end
      return best;
    endfunction

    // Bound of a cylinder's arc box, clipped to the near plane and projected
    // to tangents, 0 when the whole box lies behind the near plane
    function bit cylinder_bound(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                                input int n, output real x0, output real x1, output real y0,
                                output real y1);
      tb_mat_t eye_from_layer;
      real radius, half_angle, half_x, half_y, near_z, far_z, t, px, py;
      real cx[8], cy[8], cz[8];
      int count;
      eye_from_layer = mat_rigid_inverse(layer_from_eye(cfg, head, eye, n));
      radius = cfg.layer[n].size_a;
      half_angle = cfg.layer[n].size_b / 2.0;
      half_x = radius * fmin(half_angle, 1.0);
      half_y = radius * half_angle / cfg.layer[n].size_c;
      near_z = -radius;
      far_z = radius * fmin(half_angle * half_angle / 2.0 - 1.0, 1.0);
      for (int k = 0; k < 8; k++) begin
        mat_point(eye_from_layer, k[0] ? half_x : -half_x, k[1] ? half_y : -half_y,
                  k[2] ? far_z : near_z, cx[k], cy[k], cz[k]);
      end

      // Corners in front of the near plane, and crossings of the twelve edges
      count = 0;
      x0 = 0.0;
      x1 = 0.0;
      y0 = 0.0;
      y1 = 0.0;
      for (int k = 0; k < 8; k++) begin
        for (int axis = -1; axis < 3; axis++) begin
          int other;
          if (axis < 0) begin
            if (cz[k] > -NEAR_PLANE) continue;
            px = cx[k] / -cz[k];
            py = cy[k] / -cz[k];
          end else begin
            other = k ^ (1 << axis);
            if (other < k || ((cz[k] <= -NEAR_PLANE) == (cz[other] <= -NEAR_PLANE))) continue;
            t  = (-NEAR_PLANE - cz[k]) / (cz[other] - cz[k]);
            px = (cx[k] + t * (cx[other] - cx[k])) / NEAR_PLANE;
            py = (cy[k] + t * (cy[other] - cy[k])) / NEAR_PLANE;
          end
          px = fmax(-128.0, fmin(128.0, px));
          py = fmax(-128.0, fmin(128.0, py));
          x0 = (count == 0) ? px : fmin(x0, px);
          x1 = (count == 0) ? px : fmax(x1, px);
          y0 = (count == 0) ? py : fmin(y0, py);
          y1 = (count == 0) ? py : fmax(y1, py);
          count++;
        end
      end
      return count > 0;
    endfunction

    // Separation of a cell from a cylinder around the eye, in radians of
    // angle or metres of height on the far side, or -1 where the eye is
    // not clearly inside the radius or a corner ray runs along the axis
    function real cylinder_range_gap(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                                     input int n, input real x[4], input real y[4]);
      tb_mat_t layer_from;
      real radius, half_angle, half_height, ox, oy, oz, dx, dy, dz, qa, qb, qc, disc, t;
      real angle[4], height[4], low, high, gap, best, reach;
      real hit_x[4], hit_z[4], dir_x[4], dir_y[4], dir_z[4], plane_offset, normal, crossing;
      layer_from = layer_from_eye(cfg, head, eye, n);
      radius = cfg.layer[n].size_a;
      half_angle = cfg.layer[n].size_b / 2.0;
      half_height = radius * half_angle / cfg.layer[n].size_c;
      mat_point(layer_from, 0.0, 0.0, 0.0, ox, oy, oz);
      reach = (ox * ox + oz * oz) / (radius * radius);
      if (reach >= 1.0 - MARGIN - 1.0 / 1048576.0) return -1.0;
      for (int k = 0; k < 4; k++) begin
        mat_direction(layer_from, x[k], y[k], -1.0, dx, dy, dz);
        qa = dx * dx + dz * dz;
        if (qa == 0.0) return -1.0;
        qb = ox * dx + oz * dz;
        qc = ox * ox + oz * oz - radius * radius;
        disc = qb * qb - qa * qc;
        t = (-qb + $sqrt(disc)) / qa;
        angle[k] = $atan2(ox + t * dx, -(oz + t * dz));
        height[k] = oy + t * dy;
        hit_x[k] = ox + t * dx;
        hit_z[k] = oz + t * dz;
        dir_x[k] = dx;
        dir_y[k] = dy;
        dir_z[k] = dz;
      end

      // Corner angles unwrapped around the first one
      low  = angle[0];
      high = angle[0];
      for (int k = 1; k < 4; k++) begin
        while (angle[k] > angle[0] + PI) angle[k] -= 2.0 * PI;
        while (angle[k] <= angle[0] - PI) angle[k] += 2.0 * PI;
        low  = fmin(low, angle[k]);
        high = fmax(high, angle[k]);
      end
      best = 4.0 * PI;
      for (int turn = -1; turn <= 1; turn++) begin
        gap  = fmax(low + 2.0 * PI * turn - half_angle, -half_angle - high - 2.0 * PI * turn);
        best = fmin(best, gap);
      end
      low = fmin(fmin(height[0], height[1]), fmin(height[2], height[3]));
      high = fmax(fmax(height[0], height[1]), fmax(height[2], height[3]));

      // Heights where the corner rays cross the plane touching the far side
      // at corner 0's hit bound every ray between them
      plane_offset = radius * radius - hit_x[0] * ox - hit_z[0] * oz;
      for (int k = 1; k < 4; k++) begin
        normal = hit_x[0] * dir_x[k] + hit_z[0] * dir_z[k];
        if (normal <= 1.0e-6 * radius * $sqrt(dir_x[k] * dir_x[k] + dir_z[k] * dir_z[k]))
          return -1.0;
        crossing = oy + plane_offset * dir_y[k] / normal;
        low = fmin(low, crossing);
        high = fmax(high, crossing);
      end
      return fmax(best, fmax(low - half_height, -half_height - high));
    endfunction

    // Whether a pixel centre of the cell can hit the layer between the eye
    // and the near plane. Each pixel ray is a convex combination of the
    // corner rays and so no longer than the longest, which bounds the eye's
    // distance from such a hit.
    function bit near_surface(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                              input int n, input real x[4], input real y[4]);
      real longest, ex, ey, ez, gap;
      longest = 0.0;
      for (int k = 0; k < 4; k++) longest = fmax(longest, $sqrt(1.0 + x[k] * x[k] + y[k] * y[k]));
      mat_point(layer_from_eye(cfg, head, eye, n), 0.0, 0.0, 0.0, ex, ey, ez);
      if (cfg.layer[n].cylinder) gap = fabs($sqrt(ex * ex + ez * ez) - cfg.layer[n].size_a);
      else gap = fabs(ez);
      return gap <= NEAR_PLANE * longest;
    endfunction

    // Every pixel centre of a cell near the layer: 1 when one hits it in
    // front of the near plane, 3 when they hit it only between the eye and
    // the near plane, 0 when none hits it
    function int band_listing(input slv_tb_cfg cfg, input int eye, input int n, input int i,
                              input int j, input tb_mat_t m);
      real rx, ry;
      tb_hit_t hit;
      int result;
      result = 0;
      for (int b = 0; b < 32; b++) begin
        for (int a = 0; a < 32; a++) begin
          ray_at(cfg, eye, i, j, (a + 0.5) / 32.0, (b + 0.5) / 32.0, rx, ry);
          hit = ray_hit(cfg.layer[n], m, rx, ry);
          if (!hit.in_rect) continue;
          if (hit.depth >= NEAR_PLANE) return 1;
          result = 3;
        end
      end
      return result;
    endfunction

    // Listing of one layer in one cell_index: 0 never, 1 always, 2 either,
    // 3 either with its pixels accepted without the layer
    function int listing(input slv_tb_cfg cfg, input tb_pose_t head, input int eye, input int n,
                         input int i, input int j, input tb_mat_t m);
      real x[4], y[4], x0, x1, y0, y1, px[8], py[8], sep, rx, ry;
      int count;
      int state;
      bit band;
      tb_hit_t hit;
      grid_point(cfg, eye, i, j, x[0], y[0]);
      grid_point(cfg, eye, i + 1, j, x[1], y[1]);
      grid_point(cfg, eye, i, j + 1, x[2], y[2]);
      grid_point(cfg, eye, i + 1, j + 1, x[3], y[3]);
      x0   = fmin(fmin(x[0], x[1]), fmin(x[2], x[3]));
      x1   = fmax(fmax(x[0], x[1]), fmax(x[2], x[3]));
      y0   = fmin(fmin(y[0], y[1]), fmin(y[2], y[3]));
      y1   = fmax(fmax(y[0], y[1]), fmax(y[2], y[3]));

      // Pixel centres on a 6 x 6 lattice prove a listing with a hit in front
      // of the near plane. The specification leaves a layer open that pixel
      // centres hit only nearer than that, so such a cell is searched whole.
      band = 1'b0;
      for (int b = 0; b < 6; b++) begin
        for (int a = 0; a < 6; a++) begin
          ray_at(cfg, eye, i, j, (6.0 * a + 0.5) / 32.0, (6.0 * b + 0.5) / 32.0, rx, ry);
          hit = ray_hit(cfg.layer[n], m, rx, ry);
          if (hit.in_rect && hit.depth >= NEAR_PLANE) return 1;
          if (hit.in_rect) band = 1;
        end
      end
      if (band || near_surface(cfg, head, eye, n, x, y)) begin
        state = band_listing(cfg, eye, n, i, j, m);
        if (state != 0) return state;
      end
      if (cfg.layer[n].cylinder) begin
        if (!cylinder_bound(cfg, head, eye, n, px[0], px[1], py[0], py[1])) return 0;
        sep = fmax(fmax(px[0] - x1, x0 - px[1]), fmax(py[0] - y1, y0 - py[1]));
        if (sep > 2.0 * MARGIN) return 0;
        sep = cylinder_range_gap(cfg, head, eye, n, x, y);
        if (sep <= 2.0 * MARGIN) return 2;

        // The corner rays' heights do not bound those of the rays between
        // them, so a near miss of the range test is searched pixel by pixel
        if (sep < 1.0 / 16.0) begin
          for (int b = 0; b < 32; b++) begin
            for (int a = 0; a < 32; a++) begin
              ray_at(cfg, eye, i, j, (a + 0.5) / 32.0, (b + 0.5) / 32.0, rx, ry);
              hit = ray_hit(cfg.layer[n], m, rx, ry);
              if (hit.in_rect && hit.depth >= NEAR_PLANE) return 1;
            end
          end
        end
        return 0;
      end
      count = project_quad(cfg, head, eye, n, px, py);
      if (count < 3) return 0;
      sep = separation(px, py, count, x0, x1, y0, y1);
      if (sep > 2.0 * MARGIN) return 0;
      return 2;
    endfunction

    // Opaque coverage of a whole cell_index: 0 never, 1 always, 2 either.
    // The binner culls on the box of the corner tangent pairs grown by the
    // margin, which reaches past a skewed cell, so the box corners are tested.
    function int covering(input slv_tb_cfg cfg, input int eye, input int n, input int i,
                          input int j, input tb_mat_t m);
      real x, y, du, dv, cx[4], cy[4];
      tb_hit_t hit;
      int result;
      if (cfg.layer[n].cylinder || cfg.layer[n].use_alpha) return 0;
      for (int k = 0; k < 4; k++) grid_point(cfg, eye, i + k % 2, j + k / 2, cx[k], cy[k]);
      result = 1;
      for (int k = 0; k < 4; k++) begin
        x = (k % 2) ? fmax(fmax(cx[0], cx[1]), fmax(cx[2], cx[3])) + MARGIN :
            fmin(fmin(cx[0], cx[1]), fmin(cx[2], cx[3])) - MARGIN;
        y = (k / 2) ? fmax(fmax(cy[0], cy[1]), fmax(cy[2], cy[3])) + MARGIN :
            fmin(fmin(cy[0], cy[1]), fmin(cy[2], cy[3])) - MARGIN;
        hit = ray_hit(cfg.layer[n], m, x, y);
        du = 0.02 * cfg.layer[n].w0;
        dv = 0.02 * cfg.layer[n].h0;
        if (!hit.point) return 0;

        // The binner culls with the part in front of the near plane alone
        if (hit.depth < NEAR_PLANE) result = 2;
        if (hit.u < -du || hit.u > cfg.layer[n].w0 + du || hit.v < -dv
            || hit.v > cfg.layer[n].h0 + dv)
          return 0;
        if (hit.u < du || hit.u > cfg.layer[n].w0 - du || hit.v < dv
            || hit.v > cfg.layer[n].h0 - dv)
          result = 2;
      end
      return result;
    endfunction

    // Kept layers and the range of drops of one cell_index
    function void bin_cell(input slv_tb_cfg cfg, input tb_pose_t head, input int eye, input int i,
                           input int j);
      int state[LAYER_LIMIT];
      int coverage;
      int sure, either, kept;
      bit unsure_cull;
      tb_mat_t m;
      unsure_cull = 0;
      for (int n = 0; n < LAYER_LIMIT; n++) begin
        state[n] = 0;
        cell_keep[n] = 0;
        cell_maybe[n] = 0;
      end
      for (int n = LAYER_LIMIT - 1; n >= 0; n--) begin
        if (!visible(cfg, eye, n)) continue;
        m = transform(cfg, head, eye, n);
        state[n] = listing(cfg, head, eye, n, i, j, m);
        if (state[n] == 0) continue;
        coverage = covering(cfg, eye, n, i, j, m);
        if (coverage == 2 || (coverage == 1 && state[n] == 3)) unsure_cull = 1;
        if (coverage == 1 && state[n] == 1) begin
          for (int k = n - 1; k >= 0; k--) state[k] = 0;
          break;
        end
      end
      sure   = 0;
      either = 0;
      kept   = 0;
      for (int n = LAYER_LIMIT - 1; n >= 0; n--) begin
        if (state[n] == 0) continue;
        if (kept < 4) begin
          cell_keep[n]  = 1;
          cell_maybe[n] = state[n] == 3;
          kept++;
        end else if (sure < 4) begin
          cell_maybe[n] = 1;
        end
        if (state[n] == 1) sure++;
        else either++;
      end
      cell_drop_min = (sure > 4) ? sure - 4 : 0;
      cell_drop_max = (sure + either > 4) ? sure + either - 4 : 0;
      if (unsure_cull) cell_drop_min = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Pixels
    // -------------------------------------------------------------------------
    function logic [29:0] dither(input int c, input int r, input real colour[3]);
      int pattern[4] [4];
      int value  [3];
      pattern = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};
      for (int k = 0; k < 3; k++) begin
        value[k] = int'($floor(1023.0 * colour[k] + (pattern[r%4][c%4] + 0.5) / 16.0));
        if (value[k] > 1023) value[k] = 1023;
        if (value[k] < 0) value[k] = 0;
      end
      return {10'(value[2]), 10'(value[1]), 10'(value[0])};
    endfunction

    // Every pixel of one row pair, with each lane's expected sample
    function slv_tb_rowpair row_pair(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                                     input int frame, input int top_row);
      slv_tb_rowpair result;
      tb_mat_t m[LAYER_LIMIT];
      bit keep[LAYER_LIMIT];
      bit maybe[LAYER_LIMIT];
      tb_hit_t hit[4];
      real lambda[4], rx, ry;
      bit has_length[4];
      int c, index;
      tb_lane_expect_t wanted;
      tb_lane_expect_t lanes  [LAYER_LIMIT];

      result = new(frame, eye, top_row, cfg.width);
      for (int n = 0; n < LAYER_LIMIT; n++) begin
        if (visible(cfg, eye, n)) m[n] = transform(cfg, head, eye, n);
      end
      for (int cell_index = 0; cell_index < cfg.width / 32; cell_index++) begin
        if (!keep_cache.exists(cell_key(frame, eye, top_row / 32, cell_index))) begin
          bin_cell(cfg, head, eye, cell_index, top_row / 32);
          foreach (cell_keep[n]) keep[n] = cell_keep[n];
          foreach (cell_maybe[n]) maybe[n] = cell_maybe[n];
        end else begin
          foreach (keep[n]) keep[n] = keep_cache[cell_key(frame, eye, top_row/32, cell_index)][n];
          foreach (maybe[n])
          maybe[n] = maybe_cache[cell_key(frame, eye, top_row/32, cell_index)][n];
        end
        for (int quad = 0; quad < 16; quad++) begin
          for (int n = 0; n < LAYER_LIMIT; n++) begin
            for (int p = 0; p < 4; p++) begin
              c = 32 * cell_index + 2 * quad + p % 2;
              index = (p / 2) * cfg.width + c;
              result.lane[index*LAYER_LIMIT+n].listed = 0;
              result.lane[index*LAYER_LIMIT+n].in_rect = 0;
            end
            if (!keep[n] && !maybe[n]) continue;
            for (int p = 0; p < 4; p++) begin
              pixel_ray(cfg, eye, 32 * cell_index + 2 * quad + p % 2, top_row + p / 2, rx, ry);
              hit[p] = ray_hit(cfg.layer[n], m[n], rx, ry);
            end
            quad_lambda(cfg.layer[n], hit, lambda, has_length);
            for (int p = 0; p < 4; p++) begin
              c = 32 * cell_index + 2 * quad + p % 2;
              index = (p / 2) * cfg.width + c;
              wanted.listed = 1;
              wanted.maybe = maybe[n];
              lane_values(cfg.layer[n], hit[p], lambda[p], wanted);
              result.lane[index*LAYER_LIMIT+n] = wanted;
            end
          end
        end
      end

      // Blend every accepted combination
      for (int p = 0; p < 2 * cfg.width; p++) begin
        logic [29:0] accepted[$];
        for (int n = 0; n < LAYER_LIMIT; n++) lanes[n] = result.lane[p*LAYER_LIMIT+n];
        result.ambiguous[p] =
            pixel_values(cfg.background, p % cfg.width, top_row + p / cfg.width, lanes, accepted);
        result.pixel[p] = accepted[0];
        result.first[p] = result.alt_pixel.size();
        result.alternatives[p] = accepted.size();
        foreach (accepted[k]) result.alt_pixel.push_back(accepted[k]);
      end

      return result;
    endfunction

    // Every pixel that the blend may give, the nominal one first. Each layer
    // takes any of its accepted values on its own, and a layer that the
    // binner may keep or drop may also be absent, which blends as a miss. The
    // layers are varied only where they accept more than one value, and at
    // most ALTERNATIVE_LAYERS of them per pixel, which keeps the count of
    // combinations at 81 or below. Returns whether any layer may vary.
    function bit pixel_values(input logic [29:0] background, input int c, input int r,
                              input tb_lane_expect_t lanes[LAYER_LIMIT],
                              output logic [29:0] accepted[$]);
      real option [LAYER_LIMIT][LANE_VALUES+1][4];
      int  options[LAYER_LIMIT];
      int  pick   [LAYER_LIMIT];
      int  varying[$];
      int  combinations;
      int  rest;
      bit  ambiguous;
      real none   [4];
      real colour [3];
      none = '{0.0, 0.0, 0.0, 0.0};
      ambiguous = 0;
      combinations = 1;
      accepted.delete();

      // Distinct values of each listed layer
      for (int n = 0; n < LAYER_LIMIT; n++) begin
        options[n] = 0;
        if (!lanes[n].listed) continue;
        if (lanes[n].maybe) begin
          option[n][0] = none;
          options[n]   = 1;
        end
        for (int k = 0; k < lanes[n].values; k++) begin
          bit known;
          known = 0;
          for (int j = 0; j < options[n]; j++) if (option[n][j] == lanes[n].rgba[k]) known = 1;
          if (known) continue;
          option[n][options[n]] = lanes[n].rgba[k];
          options[n]++;
        end
        if (lanes[n].varies || lanes[n].maybe) ambiguous = 1;
        if (options[n] > 1 && varying.size() < ALTERNATIVE_LAYERS) begin
          varying.push_back(n);
          combinations *= options[n];
        end
      end

      // Back to front over the background
      for (int choice = 0; choice < combinations; choice++) begin
        foreach (pick[n]) pick[n] = 0;
        rest = choice;
        foreach (varying[k]) begin
          pick[varying[k]] = rest % options[varying[k]];
          rest = rest / options[varying[k]];
        end
        for (int k = 0; k < 3; k++) colour[k] = background[10*k+:10] / 1023.0;
        for (int n = 0; n < LAYER_LIMIT; n++) begin
          if (options[n] == 0) continue;
          for (int k = 0; k < 3; k++)
          colour[k] = option[n][pick[n]][k] + (1.0 - option[n][pick[n]][3]) * colour[k];
        end
        accepted.push_back(dither(c, r, colour));
      end
      return ambiguous;
    endfunction

    function longint cell_key(input int frame, input int eye, input int slice,
                              input int cell_index);
      return ((longint'(frame) * 2 + eye) * 64 + slice) * 64 + cell_index;
    endfunction

    // Bin every cell_index of one slice of one eye, giving the range of drops
    function void bin_slice(input slv_tb_cfg cfg, input tb_pose_t head, input int eye,
                            input int frame, input int slice, output int low, output int high);
      logic [LAYER_LIMIT-1:0] keep;
      low  = 0;
      high = 0;
      for (int cell_index = 0; cell_index < cfg.width / 32; cell_index++) begin
        bin_cell(cfg, head, eye, cell_index, slice);
        foreach (cell_keep[n]) keep[n] = cell_keep[n];
        keep_cache[cell_key(frame, eye, slice, cell_index)] = keep;
        foreach (cell_maybe[n]) keep[n] = cell_maybe[n];
        maybe_cache[cell_key(frame, eye, slice, cell_index)] = keep;
        low += cell_drop_min;
        high += cell_drop_max;
      end
    endfunction

    // Forget the bins of frames before this one
    function void retire(input int frame);
      longint key;
      longint doomed[$];
      if (keep_cache.first(key)) begin
        do begin if (key < cell_key(frame, 0, 0, 0)) doomed.push_back(key);
            end while (keep_cache.next(key));
      end
      foreach (doomed[k]) begin
        keep_cache.delete(doomed[k]);
        maybe_cache.delete(doomed[k]);
      end
    endfunction
  endclass

endpackage
