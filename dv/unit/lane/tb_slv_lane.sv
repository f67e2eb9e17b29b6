// =============================================================================
// tb_slv_lane.sv : lane against a double-precision geometry model
// =============================================================================

module tb_slv_lane #(
    parameter int unsigned MAX_LAYERS = 16
);

  import slv_pkg::*;

  localparam int unsigned RANDOM_QUADS = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam real PI = 3.14159265358979323846;
  localparam real POSITION_LIMIT = 1.0 / 64.0;
  localparam real FRACTION_SCALE = 1024.0;
  localparam real LEVEL_MARGIN = 1.0 / 8.0;
  // Points this close to an edge_gap of the layer may fall either way in FP32
  localparam real EDGE_MARGIN = 1.0 / 256.0;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                           clk;
  logic                           rst_n;
  slv_cfg_t                       cfg;
  slv_level_table_t               levels;
  logic                           lane_table_read;
  logic                           lane_table_bank;
  logic             [LAYER_W-1:0] lane_table_layer;
  slv_table_entry_t               table_lane_entry;
  logic                           raygen_lane_valid;
  slv_pixel_tag_t                 raygen_lane_tag;
  slv_ray_t                       raygen_lane_ray;
  slv_lane_job_t                  raygen_lane_job;
  logic                           lane_fetch_valid;
  slv_pixel_tag_t                 lane_fetch_tag;
  slv_sample_t                    lane_fetch_sample;

  slv_lane #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .cdc_eye_active   (cfg),
      .cdc_eye_levels   (levels),
      .lane_table_read  (lane_table_read),
      .lane_table_bank  (lane_table_bank),
      .lane_table_layer (lane_table_layer),
      .table_lane_entry (table_lane_entry),
      .raygen_lane_valid(raygen_lane_valid),
      .raygen_lane_tag  (raygen_lane_tag),
      .raygen_lane_ray  (raygen_lane_ray),
      .raygen_lane_job  (raygen_lane_job),
      .lane_fetch_valid (lane_fetch_valid),
      .lane_fetch_tag   (lane_fetch_tag),
      .lane_fetch_sample(lane_fetch_sample)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: tb_slv_lane watchdog expired");
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Layers: geometry for the model and FP32 transforms for the table
  // ---------------------------------------------------------------------------
  typedef real matrix_t[3][4];
  typedef real rotation_t[3][3];

  typedef struct {
    bit        cylinder;
    bit        enable;
    real       width;
    real       height;
    real       radius;
    real       angle;
    real       aspect;
    int        tex_width;
    int        tex_height;
    int        level_count;
    int        bias;
    rotation_t rotation[2];
    real       position[2][3];
    matrix_t   xform[2];
  } layer_t;

  layer_t           layer      [LAYER_LIMIT];
  slv_table_entry_t table_entry[          2] [LAYER_LIMIT];

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real random_real(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967295.0);
  endfunction

  function automatic real random_log(real low, real high);
    return $exp(random_real($ln(low), $ln(high)));
  endfunction

  // FP32 conversions through the double's bits, rounding to nearest even and
  // flushing subnormals, because shortreal is not single precision everywhere
  function automatic fp32_t fp32_bits(real value);
    logic [63:0] bits;
    int          exponent;
    logic [23:0] fraction;
    logic        increment;
    bits = $realtobits(value);
    if (bits[62:52] == 11'h7FF)
      return (bits[51:0] != '0) ? 32'h7FC0_0000 : {bits[63], 31'h7F80_0000};
    if (bits[62:52] == '0) return {bits[63], 31'd0};
    exponent  = int'(bits[62:52]) - 1023 + 127;
    increment = bits[28] && ((bits[27:0] != '0) || bits[29]);
    fraction  = {1'b0, bits[51:29]} + 24'(increment);
    if (fraction[23]) exponent++;
    if (exponent >= 255) return {bits[63], 31'h7F80_0000};
    if (exponent <= 0) return {bits[63], 31'd0};
    return {bits[63], 8'(exponent), fraction[22:0]};
  endfunction

  function automatic real fp32_value(fp32_t bits);
    if (bits[30:23] == '0) return bits[31] ? -0.0 : 0.0;
    if (bits[30:23] == '1) return $bitstoreal({bits[31], 11'h7FF, bits[22:0], 29'd0});
    return $bitstoreal({bits[31], 11'(int'(bits[30:23]) - 127 + 1023), bits[22:0], 29'd0});
  endfunction

  function automatic real fp32_round(real value);
    return fp32_value(fp32_bits(value));
  endfunction

  // Rotation from yaw about y, pitch about x and roll about z
  function automatic rotation_t make_rotation(real yaw, real pitch, real roll);
    rotation_t ry;
    rotation_t rx;
    rotation_t rz;
    rotation_t rxz;
    rotation_t result;
    ry = '{'{$cos(yaw), 0.0, $sin(yaw)}, '{0.0, 1.0, 0.0}, '{-$sin(yaw), 0.0, $cos(yaw)}};
    rx = '{'{1.0, 0.0, 0.0}, '{0.0, $cos(pitch), -$sin(pitch)}, '{0.0, $sin(pitch), $cos(pitch)}};
    rz = '{'{$cos(roll), -$sin(roll), 0.0}, '{$sin(roll), $cos(roll), 0.0}, '{0.0, 0.0, 1.0}};
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        rxz[i][j] = 0.0;
        for (int k = 0; k < 3; k++) rxz[i][j] += rx[i][k] * rz[k][j];
      end
    end
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        result[i][j] = 0.0;
        for (int k = 0; k < 3; k++) result[i][j] += ry[i][k] * rxz[k][j];
      end
    end
    return result;
  endfunction

  // Layer-from-eye with the scale S folded into the rows, rounded to FP32
  function automatic matrix_t make_xform(layer_t l, int bank);
    real     inverse[3] [4];
    real     scale  [3];
    real     offset [3];
    matrix_t result;
    for (int i = 0; i < 3; i++) begin
      inverse[i][3] = 0.0;
      for (int j = 0; j < 3; j++) begin
        inverse[i][j] = l.rotation[bank][j][i];
        inverse[i][3] -= l.rotation[bank][j][i] * l.position[bank][j];
      end
    end
    if (!l.cylinder) begin
      scale  = '{l.tex_width / l.width, -l.tex_height / l.height, 1.0};
      offset = '{l.tex_width / 2.0, l.tex_height / 2.0, 0.0};
    end else begin
      scale  = '{1.0 / l.radius, -l.tex_height * l.aspect / (l.radius * l.angle), 1.0 / l.radius};
      offset = '{0.0, l.tex_height / 2.0, 0.0};
    end
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 4; j++) begin
        result[i][j] = fp32_round(scale[i] * inverse[i][j] + ((j == 3) ? offset[i] : 0.0));
      end
    end
    return result;
  endfunction

  // Level offsets in lines from the texture base
  function automatic int tiles_per_row(int tex_width, int level);
    int width_level;
    width_level = (tex_width >> level) > 0 ? (tex_width >> level) : 1;
    return (width_level + 7) / 8;
  endfunction

  task automatic make_level_table(int index);
    int offset;
    offset = 0;
    for (int level = 0; level < LEVEL_LIMIT; level++) begin
      int height_level;
      levels[index][level] = LEVEL_OFFSET_W'(offset);
      height_level = (layer[index].tex_height >> level) > 0 ? (layer[index].tex_height >> level) : 1;
      offset += tiles_per_row(layer[index].tex_width, level) * ((height_level + 3) / 4);
    end
  endtask

  task automatic write_layer(int index);
    slv_layer_cfg_t c;
    c = '0;
    c.enable = layer[index].enable;
    c.cylinder = layer[index].cylinder;
    c.eye_mask = 2'b11;
    c.straight_alpha = 1'($urandom);
    c.use_alpha = 1'($urandom);
    c.format = slv_format_e'($urandom_range(0, 3));
    c.levels = LEVEL_W'(layer[index].level_count);
    c.lod_bias = LOD_BIAS_W'(layer[index].bias);
    c.size_a = fp32_bits(layer[index].cylinder ? layer[index].radius : layer[index].width);
    c.size_b = fp32_bits(layer[index].cylinder ? layer[index].angle : layer[index].height);
    c.size_c = fp32_bits(layer[index].aspect);
    c.tex_base = {$urandom, 1'($urandom)};
    c.tex_width = TEX_DIM_W'(layer[index].tex_width);
    c.tex_height = TEX_DIM_W'(layer[index].tex_height);
    cfg.layer[index] = c;
    // The model works on the FP32 values the lane sees
    layer[index].angle = fp32_value(c.size_b);
    for (int bank = 0; bank < 2; bank++) begin
      layer[index].xform[bank] = make_xform(layer[index], bank);
      table_entry[bank][index] = '0;
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 4; j++) begin
          table_entry[bank][index].xform[i][j] = fp32_bits(layer[index].xform[bank][i][j]);
          table_entry[bank][index].bound[i][j] = 32'($urandom);
        end
      end
    end
    make_level_table(index);
  endtask

  function automatic int random_size();
    case ($urandom_range(
        0, 5
    ))
      0: return $urandom_range(1, 16);
      1: return 4096;
      default: return int'(random_log(16.0, 4096.0));
    endcase
  endfunction

  task automatic random_layer(int index, bit cylinder);
    layer_t l;
    real    distance;
    real    azimuth;
    real    elevation;
    l = layer[index];
    l.cylinder = cylinder;
    l.enable = $urandom_range(0, 7) != 0;
    l.tex_width = random_size();
    l.tex_height = random_size();
    l.level_count = $urandom_range(0, 13);
    l.bias = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 255) - 128 :
        $urandom_range(0, 48) - 24;
    l.width = random_real(0.2, 3.0);
    l.height = random_real(0.2, 3.0);
    l.radius = random_real(0.5, 5.0);
    l.angle = random_real(0.3, 2.0 * PI - 0.01);
    l.aspect = random_real(0.5, 4.0);
    for (int bank = 0; bank < 2; bank++) begin
      if (!cylinder) begin
        distance = random_log(0.3, 8.0);
        azimuth = random_real(-0.7, 0.7);
        elevation = random_real(-0.5, 0.5);
        l.position[bank] = '{
            distance * $sin(azimuth),
            distance * $sin(elevation),
            -distance * $cos(azimuth) * $cos(elevation)
        };
        l.rotation[bank] =
            make_rotation(random_real(-1.3, 1.3), random_real(-1.3, 1.3), random_real(-PI, PI));
      end else begin
        // Eye covered the radius for most, outside for the rest
        if ($urandom_range(0, 2) != 0) begin
          l.position[bank] = '{
              random_real(-0.4, 0.4) * l.radius,
              random_real(-1.0, 1.0),
              random_real(-0.4, 0.4) * l.radius
          };
        end else begin
          l.position[bank] = '{
              random_real(-2.0, 2.0),
              random_real(-1.0, 1.0),
              -l.radius - random_real(0.5, 5.0)
          };
        end
        l.rotation[bank] =
            make_rotation(random_real(-PI, PI), random_real(-0.3, 0.3), random_real(-0.3, 0.3));
      end
    end
    layer[index] = l;
    write_layer(index);
  endtask

  // A floor at y = -1 with exact zeros, for parallel and behind-the-eye rays
  task automatic floor_layer(int index);
    layer_t l;
    l = layer[index];
    l.cylinder = 1'b0;
    l.enable = 1'b1;
    l.tex_width = 1024;
    l.tex_height = 1024;
    l.level_count = 11;
    l.bias = 0;
    l.width = 4.0;
    l.height = 4.0;
    for (int bank = 0; bank < 2; bank++) begin
      l.rotation[bank] = '{'{1.0, 0.0, 0.0}, '{0.0, 0.0, 1.0}, '{0.0, -1.0, 0.0}};
      l.position[bank] = '{0.0, -1.0, -2.0};
    end
    layer[index] = l;
    write_layer(index);
  endtask

  // A nearly closed cylinder around the eye with its seam straight ahead
  task automatic seam_layer(int index);
    layer_t l;
    l = layer[index];
    l.cylinder = 1'b1;
    l.enable = 1'b1;
    l.tex_width = 2048;
    l.tex_height = 512;
    l.level_count = 12;
    l.bias = 0;
    l.radius = 2.0;
    l.angle = 2.0 * PI - 0.02;
    l.aspect = 2.0;
    // Bank 1 is upside down, so its u rises to the right across the seam
    l.rotation[0] = make_rotation(PI, 0.0, 0.0);
    l.rotation[1] = make_rotation(0.0, PI, 0.0);
    for (int bank = 0; bank < 2; bank++) l.position[bank] = '{0.0, 0.0, 0.0};
    layer[index] = l;
    write_layer(index);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit  exists;
    bit  covered;
    int  surface;
    real u;
    real v;
    // Distance of the point to the nearest rectangle edge_gap, in texels
    real edge_gap;
  } model_point_t;

  function automatic real edge_distance(real u, real v, int tex_width, int tex_height);
    real distance;
    distance = magnitude(u);
    if (magnitude(u - tex_width) < distance) distance = magnitude(u - tex_width);
    if (magnitude(v) < distance) distance = magnitude(v);
    if (magnitude(v - tex_height) < distance) distance = magnitude(v - tex_height);
    return distance;
  endfunction

  function automatic bit positive_finite(real t);
    return t > 0.0 && t < 1.0e300;
  endfunction

  function automatic model_point_t model_pixel(layer_t l, int bank, real ray_x, real ray_y);
    model_point_t result;
    real origin[3];
    real direction[3];
    result = '{exists: 0, covered: 0, surface: 0, u: 0.0, v: 0.0, edge_gap: 1.0e9};
    for (int i = 0; i < 3; i++) begin
      origin[i] = l.xform[bank][i][3];
      direction[i] = l.xform[bank][i][0] * ray_x + l.xform[bank][i][1] * ray_y -
          l.xform[bank][i][2];
    end
    if (!l.cylinder) begin
      real t;
      if (direction[2] == 0.0) return result;
      t = -origin[2] / direction[2];
      if (!positive_finite(t)) return result;
      result.exists = 1;
      result.u = origin[0] + t * direction[0];
      result.v = origin[1] + t * direction[1];
      result.covered = result.u >= 0.0 && result.u < l.tex_width && result.v >= 0.0 &&
          result.v < l.tex_height;
      result.edge_gap = edge_distance(result.u, result.v, l.tex_width, l.tex_height);
    end else begin
      real a, b, c, discriminant, q;
      real root[2];
      real u[2];
      real v[2];
      bit valid[2];
      bit covered[2];
      a = direction[0] * direction[0] + direction[2] * direction[2];
      b = origin[0] * direction[0] + origin[2] * direction[2];
      c = origin[0] * origin[0] + origin[2] * origin[2] - 1.0;
      discriminant = b * b - a * c;
      if (a == 0.0 || discriminant < 0.0) return result;
      q = -(b + ((b < 0.0) ? -$sqrt(discriminant) : $sqrt(discriminant)));
      root[0] = q / a;
      root[1] = (q != 0.0) ? c / q : 1.0e308;
      if (root[1] < root[0]) begin
        real swap;
        swap = root[0];
        root[0] = root[1];
        root[1] = swap;
      end
      for (int s = 0; s < 2; s++) begin
        real x, z, angle;
        valid[s] = positive_finite(root[s]);
        x = origin[0] + root[s] * direction[0];
        z = origin[2] + root[s] * direction[2];
        v[s] = origin[1] + root[s] * direction[1];
        angle = $atan2(x, -z);
        u[s] = l.tex_width * (angle / l.angle + 0.5);
        covered[s] = valid[s] && u[s] >= 0.0 && u[s] < l.tex_width && v[s] >= 0.0 &&
            v[s] < l.tex_height;
      end
      for (int s = 0; s < 2; s++) begin
        // Both roots near an edge_gap count, because either may be chosen
        if (valid[s]) begin
          real distance;
          distance = edge_distance(u[s], v[s], l.tex_width, l.tex_height);
          if (distance < result.edge_gap) result.edge_gap = distance;
        end
      end
      for (int s = 1; s >= 0; s--) begin
        if (valid[s]) begin
          result.exists = 1;
          result.surface = s;
          result.u = u[s];
          result.v = v[s];
        end
      end
      for (int s = 1; s >= 0; s--) begin
        if (covered[s]) begin
          result.covered = 1;
          result.surface = s;
          result.u = u[s];
          result.v = v[s];
        end
      end
    end
    return result;
  endfunction

  task automatic debug_model(layer_t l, int bank, real ray_x, real ray_y);
    real o[3];
    real d[3];
    real a, b, c, disc, q, t1, t2;
    for (int i = 0; i < 3; i++) begin
      o[i] = l.xform[bank][i][3];
      d[i] = l.xform[bank][i][0] * ray_x + l.xform[bank][i][1] * ray_y - l.xform[bank][i][2];
    end
    a = d[0] * d[0] + d[2] * d[2];
    b = o[0] * d[0] + o[2] * d[2];
    c = o[0] * o[0] + o[2] * o[2] - 1.0;
    disc = b * b - a * c;
    q = -(b + ((b < 0.0) ? -$sqrt(disc) : $sqrt(disc)));
    t1 = q / a;
    t2 = c / q;
    $display("model D %h %h %h c %h a %h b %h disc %h q %h ta %h tb %h", fp32_bits(d[0]),
             fp32_bits(d[1]), fp32_bits(d[2]), fp32_bits(c), fp32_bits(a), fp32_bits(b), fp32_bits(
             disc), fp32_bits(q), fp32_bits(t1), fp32_bits(t2));
    for (int s = 0; s < 2; s++) begin
      real t, x, z;
      t = s == 0 ? t1 : t2;
      x = o[0] + t * d[0];
      z = o[2] + t * d[2];
      $display("model root %f x %h z %h v %f angle %h u %f", t, fp32_bits(x), fp32_bits(z),
               o[1] + t * d[1], fp32_bits($atan2(x, -z)), l.tex_width * ($atan2(x, -z)
               / l.angle + 0.5));
    end
  endtask

  // How far the point moves when the ray moves by a few FP32 ulps. Rays that
  // graze a surface are ill-conditioned, and the lane's FP32 rounding of the
  // direction alone moves their points by about this much.
  localparam real RAY_PERTURBATION = 1.0 / 2097152.0;

  function automatic real sensitivity(layer_t l, int bank, real ray_x, real ray_y,
                                      model_point_t point);
    real worst;
    worst = 0.0;
    for (int k = 0; k < 4; k++) begin
      model_point_t moved;
      real dx;
      real dy;
      dx = (k == 0) ? RAY_PERTURBATION : ((k == 1) ? -RAY_PERTURBATION : 0.0);
      dy = (k == 2) ? RAY_PERTURBATION : ((k == 3) ? -RAY_PERTURBATION : 0.0);
      moved = model_pixel(l, bank, ray_x * (1.0 + dx), ray_y * (1.0 + dy));
      if (moved.exists != point.exists || moved.surface != point.surface) return 1.0e9;
      if (point.exists) begin
        if (magnitude(moved.u - point.u) > worst) worst = magnitude(moved.u - point.u);
        if (magnitude(moved.v - point.v) > worst) worst = magnitude(moved.v - point.v);
      end
    end
    return worst;
  endfunction

  int unsigned seam_wraps;
  int unsigned resets;

  // Squared derivative length of one pixel pair, wrapped on a cylinder
  function automatic real pair_length(layer_t l, model_point_t a, model_point_t b);
    real du;
    real dv;
    real half_period;
    du = a.u - b.u;
    dv = a.v - b.v;
    if (l.cylinder) begin
      half_period = l.tex_width * PI / l.angle;
      if (du > half_period || du <= -half_period) seam_wraps++;
      if (du > half_period) du -= 2.0 * half_period;
      else if (du <= -half_period) du += 2.0 * half_period;
    end
    return du * du + dv * dv;
  endfunction

  function automatic bit pair_on(model_point_t a, model_point_t b, int surface);
    return a.exists && b.exists && a.surface == surface && b.surface == surface;
  endfunction

  // Level-0 LOD per surface, -1e9 where the quad has no derivative
  task automatic model_lod(layer_t l, model_point_t p[4], output real lod[2]);
    real length[2];
    bit  found [2];
    for (int s = 0; s < 2; s++) begin
      real dx;
      real dy;
      bit  found_x;
      bit  found_y;
      found_x = 1;
      found_y = 1;
      dx = 0.0;
      dy = 0.0;
      if (pair_on(p[1], p[0], s)) dx = pair_length(l, p[1], p[0]);
      else if (pair_on(p[3], p[2], s)) dx = pair_length(l, p[3], p[2]);
      else found_x = 0;
      if (pair_on(p[2], p[0], s)) dy = pair_length(l, p[2], p[0]);
      else if (pair_on(p[3], p[1], s)) dy = pair_length(l, p[3], p[1]);
      else found_y = 0;
      found[s]  = found_x || found_y;
      length[s] = $sqrt((dx > dy) ? dx : dy);
    end
    if (!found[0]) length[0] = length[1];
    if (!found[1]) length[1] = length[0];
    for (int s = 0; s < 2; s++) begin
      lod[s] = (length[s] > 0.0) ? $ln(length[s]) / $ln(2.0) + l.bias / 16.0 : -1.0e9;
    end
  endtask

  function automatic int level_of(layer_t l, real lod);
    int top;
    int level;
    top = (l.level_count == 0) ? 0 : l.level_count - 1;
    if (lod < -1000.0) return 0;
    level = int'($ceil(lod));
    if (level < 0) level = 0;
    if (level > top) level = top;
    return level;
  endfunction

  // Texel position at a level, clamped to the edge_gap
  function automatic real texel_position(real coordinate, int level, int size);
    real position;
    int  size_level;
    size_level = (size >> level) > 0 ? (size >> level) : 1;
    position   = coordinate / (2.0 ** level) - 0.5;
    if ($floor(position) < 0.0) return 0.0;
    if ($floor(position) >= size_level - 1) return real'(size_level - 1);
    return position;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    int             layer;
    int             bank;
    slv_pixel_tag_t tag;
    slv_lane_job_t  job;
    model_point_t   point;
    real            spread;
    bit             unstable;
    real            lod;
    string          quad_note;
    int unsigned    issue_cycle;
  } expected_t;

  expected_t   expected_q        [          $];
  int unsigned errors;
  int unsigned samples;
  int unsigned hits;
  int unsigned edge_accepts;
  int unsigned level_accepts;
  int unsigned unstable_accepts;
  int unsigned level_clamps_low;
  int unsigned level_clamps_high;
  int unsigned edge_clamps;
  int unsigned misses_parallel;
  int unsigned misses_behind;
  int unsigned cylinder_hits     [          2];
  real         worst_position;
  real         worst_widened;
  int unsigned widened;
  int          level_seen        [LEVEL_LIMIT];

  task automatic fail(string detail);
    errors++;
    if (errors <= 20) $display("ERROR: %s", detail);
  endtask

  function automatic bit near_boundary(real lod);
    return magnitude(lod - $floor(lod + 0.5)) < LEVEL_MARGIN;
  endfunction

  task automatic check_sample(expected_t e);
    layer_t l;
    bit     hit_expected;
    int     level_expected;
    int     level;
    real    position_x;
    real    position_y;
    real    error_x;
    real    error_y;
    real    tolerance;
    int     offset;
    longint line_expected;
    l = layer[e.layer];
    samples++;
    if (cycle - e.issue_cycle != LANE_LATENCY) begin
      fail($sformatf("latency %0d, expected %0d", cycle - e.issue_cycle, LANE_LATENCY));
    end
    if (lane_fetch_tag != e.tag) fail("tag changed on its way through the lane");
    hit_expected = e.point.covered && e.job.valid && l.enable && e.layer < MAX_LAYERS;
    if (lane_fetch_sample.hit != hit_expected) begin
      if (e.point.edge_gap < EDGE_MARGIN + 2.0 * e.spread) begin
        edge_accepts++;
      end else begin
        fail($sformatf(
             "layer %0d cylinder %0d hit %0b expected %0b (u %f v %f size %0dx%0d)",
             e.layer,
             l.cylinder,
             lane_fetch_sample.hit,
             hit_expected,
             e.point.u,
             e.point.v,
             l.tex_width,
             l.tex_height
             ));
        if (errors <= 3) begin
          $display("  issue cycle %0d", e.issue_cycle);
          $display("  surface %0d edge %f angle %f radius %f job %0b enable %0b", e.point.surface,
                   e.point.edge_gap, l.angle, l.radius, e.job.valid, l.enable);
        end
      end
      return;
    end
    if (!hit_expected) return;
    hits++;
    if (l.cylinder) cylinder_hits[e.point.surface]++;

    // Attributes
    if (lane_fetch_sample.rank != e.job.rank ||
        lane_fetch_sample.attr.format != cfg.layer[e.layer].format ||
        lane_fetch_sample.attr.straight_alpha != cfg.layer[e.layer].straight_alpha ||
        lane_fetch_sample.attr.ignore_alpha != !cfg.layer[e.layer].use_alpha) begin
      fail("attributes or rank differ");
    end

    // Level
    level_expected = level_of(l, e.lod);
    level = lane_fetch_sample.level;
    if (level != level_expected) begin
      if (near_boundary(
              e.lod
          ) && (level == level_of(
              l, e.lod - LEVEL_MARGIN
          ) || level == level_of(
              l, e.lod + LEVEL_MARGIN
          ))) begin
        level_accepts++;
      end else if (e.unstable) begin
        unstable_accepts++;
      end else begin
        fail($sformatf(
             "layer %0d level %0d expected %0d (lod %f) cycle %0d quad %s",
             e.layer,
             level,
             level_expected,
             e.lod,
             e.issue_cycle,
             e.quad_note
             ));
        return;
      end
    end
    level_seen[level]++;
    if (level == 0 && e.lod < 0.0) level_clamps_low++;
    if (l.level_count > 1 && level == l.level_count - 1 && e.lod > level) level_clamps_high++;

    // Texel position at the level the lane chose
    position_x = texel_position(e.point.u, level, l.tex_width);
    position_y = texel_position(e.point.v, level, l.tex_height);
    error_x =
        magnitude(position_x - (lane_fetch_sample.x + lane_fetch_sample.frac_x / FRACTION_SCALE));
    error_y =
        magnitude(position_y - (lane_fetch_sample.y + lane_fetch_sample.frac_y / FRACTION_SCALE));
    tolerance = POSITION_LIMIT + 2.0 * e.spread / (2.0 ** level);
    if (tolerance > POSITION_LIMIT * 1.25) begin
      widened++;
      if (error_x > worst_widened) worst_widened = error_x;
      if (error_y > worst_widened) worst_widened = error_y;
    end else begin
      if (error_x > worst_position) worst_position = error_x;
      if (error_y > worst_position) worst_position = error_y;
    end
    if (error_x > tolerance || error_y > tolerance) begin
      fail($sformatf(
           "cycle %0d layer %0d cyl %0d level %0d position (%0d + %0d/1024, %0d + %0d/1024) expected (%f, %f)",
           e.issue_cycle,
           e.layer,
           l.cylinder,
           level,
           lane_fetch_sample.x,
           lane_fetch_sample.frac_x,
           lane_fetch_sample.y,
           lane_fetch_sample.frac_y,
           position_x,
           position_y
           ));
    end
    if (lane_fetch_sample.frac_x == 0 && (lane_fetch_sample.x == 0 ||
        lane_fetch_sample.x == ((l.tex_width >> level) > 0 ? (l.tex_width >> level) : 1) - 1)) begin
      edge_clamps++;
    end

    // Tiled line address from the lane's own texel
    offset = levels[e.layer][level];
    line_expected = longint'(cfg.layer[e.layer].tex_base) + offset +
        (lane_fetch_sample.y / 4) * tiles_per_row(l.tex_width, level) + lane_fetch_sample.x / 8;
    if (lane_fetch_sample.line != LINE_ADDR_W'(line_expected) ||
        lane_fetch_sample.tiles_per_row != TILE_ROW_W'(tiles_per_row(
            l.tex_width, level
        ))) begin
      fail($sformatf("line %h expected %h", lane_fetch_sample.line, line_expected));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && lane_fetch_valid) begin
      if (expected_q.size() == 0) begin
        fail("sample with no pixel");
      end else begin
        check_sample(expected_q.pop_front());
      end
    end
  end

  // Internal values of one pixel, for debugging a failing case
  int unsigned debug_cycle;
  initial if (!$value$plusargs("debug_cycle=%d", debug_cycle)) debug_cycle = 0;
  always @(negedge clk) begin
    if (debug_cycle != 0) begin
      if (cycle == debug_cycle + u_lane.S_DIRECTION)
        $display(
            "D %h %h %h c %h",
            u_lane.direction[0],
            u_lane.direction[1],
            u_lane.direction[2],
            u_lane.constant_c
        );
      if (cycle == debug_cycle + u_lane.S_COEFFICIENTS)
        $display("a %h b %h", u_lane.coefficient_a, u_lane.coefficient_b);
      if (cycle == debug_cycle + u_lane.S_DISCRIMINANT) $display("disc %h", u_lane.discriminant);
      if (cycle == debug_cycle + u_lane.S_ROOT) $display("root %h", u_lane.root);
      if (cycle == debug_cycle + u_lane.S_Q) $display("q %h", u_lane.q);
      if (cycle == debug_cycle + u_lane.S_T)
        $display("ta %h tb %h", u_lane.root_a_t, u_lane.root_b);
      if (cycle == debug_cycle + u_lane.S_ORDER)
        $display("t1 %h t2 %h", u_lane.t1_order, u_lane.t2_order);
      if (cycle == debug_cycle + u_lane.S_HIT)
        $display(
            "p0 %h %h %h p1 %h %h %h",
            u_lane.point[0][0],
            u_lane.point[0][1],
            u_lane.point[0][2],
            u_lane.point[1][0],
            u_lane.point[1][1],
            u_lane.point[1][2]
        );
      if (cycle == debug_cycle + u_lane.S_ANGLE)
        $display("angle %h %h scale %h", u_lane.angle[0], u_lane.angle[1], u_lane.scale);
      if (cycle == debug_cycle + u_lane.S_U)
        $display(
            "u %h %h w %h h %h",
            u_lane.u_arc[0],
            u_lane.u_arc[1],
            u_lane.width_select,
            u_lane.height_select
        );
    end
  end

  // ---------------------------------------------------------------------------
  // Transform table, entry on the cycle after the read
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (lane_table_read) table_lane_entry <= table_entry[lane_table_bank][lane_table_layer];
    else table_lane_entry <= 'x;
  end

  always @(negedge clk) begin
    if (rst_n && raygen_lane_valid && (!lane_table_read ||
        lane_table_bank != raygen_lane_tag.bank || lane_table_layer != raygen_lane_job.layer)) begin
      fail("table read does not follow the pixel");
    end
  end

  // ---------------------------------------------------------------------------
  // Quad driver
  // ---------------------------------------------------------------------------
  // Rays towards a point of the layer, in eye-space tangents
  function automatic bit aim(layer_t l, int bank, real target_u, real target_v, output real x,
                             output real y);
    real local_point[3];
    real eye[3];
    if (!l.cylinder) begin
      local_point = '{
          l.width * (target_u / l.tex_width - 0.5),
          l.height * (0.5 - target_v / l.tex_height),
          0.0
      };
    end else begin
      real angle;
      angle = (target_u / l.tex_width - 0.5) * l.angle;
      local_point = '{
          l.radius * $sin(angle),
          (0.5 - target_v / l.tex_height) * l.radius * l.angle / l.aspect,
          -l.radius * $cos(angle)
      };
    end
    for (int i = 0; i < 3; i++) begin
      eye[i] = l.position[bank][i];
      for (int j = 0; j < 3; j++) eye[i] += l.rotation[bank][i][j] * local_point[j];
    end
    if (eye[2] > -1.0e-3) return 0;
    x = -eye[0] / eye[2];
    y = -eye[1] / eye[2];
    return magnitude(x) < 20.0 && magnitude(y) < 20.0;
  endfunction

  task automatic drive_quad(int index, int bank, real x0, real y0, real step_x, real step_y,
                            real skew);
    real            ray_x    [4];
    real            ray_y    [4];
    model_point_t   point    [4];
    real            lod      [2];
    real            spread   [4];
    bit             unstable;
    slv_lane_job_t  job;
    slv_pixel_tag_t tag;
    job.valid = $urandom_range(0, 9) != 0;
    job.layer = LAYER_W'(index);
    job.rank = RANK_W'($urandom);
    tag = '0;
    tag.frame = 1'($urandom);
    tag.row = COORD_W'($urandom);
    tag.col = COORD_W'($urandom);
    tag.first_pass = 1'($urandom);
    tag.last_pass = 1'($urandom);
    tag.bank = bank[0];
    ray_x = '{x0, x0 + step_x, x0 + skew, x0 + step_x + skew};
    ray_y = '{y0, y0 + skew, y0 - step_y, y0 - step_y + skew};
    for (int p = 0; p < 4; p++) begin
      ray_x[p] = fp32_round(ray_x[p]);
      ray_y[p] = fp32_round(ray_y[p]);
      point[p] = model_pixel(layer[index], bank, ray_x[p], ray_y[p]);
      if (!layer[index].cylinder && point[p].exists == 0) begin
        real d;
        d = layer[index].xform[bank][2][0] * ray_x[p] + layer[index].xform[bank][2][1] * ray_y[p] -
            layer[index].xform[bank][2][2];
        if (d == 0.0) misses_parallel++;
        else misses_behind++;
      end
    end
    model_lod(layer[index], point, lod);
    // A pixel whose point appears, vanishes or changes surface under a few ulps
    // of ray change makes the quad's derivatives uncertain
    unstable = 0;
    for (int p = 0; p < 4; p++) begin
      spread[p] = sensitivity(layer[index], bank, ray_x[p], ray_y[p], point[p]);
      if (spread[p] >= 1.0e9) unstable = 1;
    end
    for (int p = 0; p < 4; p++) begin
      expected_t e;
      tag.quad_pos = slv_quad_pos_e'(p);
      raygen_lane_valid = 1'b1;
      raygen_lane_tag = tag;
      raygen_lane_ray.x = fp32_bits(ray_x[p]);
      raygen_lane_ray.y = fp32_bits(ray_y[p]);
      raygen_lane_job = job;
      e.layer = index;
      e.bank = bank;
      e.tag = tag;
      e.job = job;
      e.point = point[p];
      e.spread = spread[p];
      e.unstable = unstable;
      e.quad_note = $sformatf(
          "exists %0b%0b%0b%0b surface %0d%0d%0d%0d lod %f %f",
          point[0].exists,
          point[1].exists,
          point[2].exists,
          point[3].exists,
          point[0].surface,
          point[1].surface,
          point[2].surface,
          point[3].surface,
          lod[0],
          lod[1]
      );
      e.lod = lod[point[p].surface];
      e.issue_cycle = cycle;
      if (debug_cycle != 0 && cycle == debug_cycle)
        debug_model(layer[index], bank, ray_x[p], ray_y[p]);
      expected_q.push_back(e);
      @(negedge clk);
    end
    raygen_lane_valid = 1'b0;
    raygen_lane_ray   = 'x;
    raygen_lane_tag   = 'x;
    repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 5) : 0) @(negedge clk);
  endtask

  task automatic random_quad();
    int index;
    int bank;
    real x0;
    real y0;
    real step;
    real step_y;
    real skew;
    real target_u;
    real target_v;
    layer_t l;
    index = $urandom_range(0, LAYER_LIMIT - 1);
    bank = $urandom_range(0, 1);
    l = layer[index];
    step = random_log(2.0e-5, 5.0e-2);
    step_y = step * random_real(0.5, 2.0);
    skew = step * random_real(-0.3, 0.3);
    case ($urandom_range(
        0, 9
    ))
      // Texture edges
      0: begin
        target_u = ($urandom_range(0, 1) != 0) ? random_real(-0.02, 0.02) * l.tex_width :
            l.tex_width * random_real(0.98, 1.02);
        target_v = random_real(0.0, 1.0) * l.tex_height;
      end
      1: begin
        target_u = random_real(0.0, 1.0) * l.tex_width;
        target_v = ($urandom_range(0, 1) != 0) ? random_real(-0.02, 0.02) * l.tex_height :
            l.tex_height * random_real(0.98, 1.02);
      end
      // Anywhere
      2: begin
        target_u = 1.0e9;
        target_v = 1.0e9;
      end
      default: begin
        target_u = random_real(-0.1, 1.1) * l.tex_width;
        target_v = random_real(-0.1, 1.1) * l.tex_height;
      end
    endcase
    if (target_u > 1.0e8 || !aim(l, bank, target_u, target_v, x0, y0)) begin
      x0 = random_real(-1.5, 1.5);
      y0 = random_real(-1.5, 1.5);
    end
    drive_quad(index, bank, x0, y0, step, step_y, skew);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    samples = 0;
    hits = 0;
    edge_accepts = 0;
    level_accepts = 0;
    unstable_accepts = 0;
    level_clamps_low = 0;
    level_clamps_high = 0;
    edge_clamps = 0;
    misses_parallel = 0;
    misses_behind = 0;
    seam_wraps = 0;
    resets = 0;
    cylinder_hits = '{0, 0};
    worst_position = 0.0;
    worst_widened = 0.0;
    widened = 0;
    level_seen = '{default: 0};
    cycle = 0;
    cfg = '0;
    levels = '0;
    rst_n = 1'b0;
    raygen_lane_valid = 1'b0;
    raygen_lane_tag = '0;
    raygen_lane_ray = '0;
    raygen_lane_job = '0;

    for (int index = 0; index < LAYER_LIMIT; index++) begin
      random_layer(index, index >= 8);
    end
    floor_layer(7);
    seam_layer(8);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Parallel to the floor, behind the eye, then onto it
    for (int i = 0; i < 8; i++) drive_quad(7, i % 2, random_real(-1.0, 1.0), 0.0, 0.01, 0.0, 0.0);
    for (int i = 0; i < 8; i++) drive_quad(7, i % 2, random_real(-1.0, 1.0), 0.3, 0.01, 0.01, 0.0);
    for (int i = 0; i < 16; i++) begin
      drive_quad(7, i % 2, random_real(-1.0, 1.0), -random_log(0.05, 1.0), 0.001, 0.001, 0.0);
    end

    // Quads across the seam of the nearly closed cylinder
    for (int i = 0; i < 128; i++) begin
      real step;
      step = random_log(0.005, 0.04);
      drive_quad(8, i % 2, random_real(-0.04, 0.04), random_real(-0.3, 0.3), step, step, 0.0);
    end

    // Random quads, with a new scene every 500
    for (int quad = 0; quad < RANDOM_QUADS; quad++) begin
      // Core reset with pixels in flight, which are lost
      if (quad == RANDOM_QUADS / 2) begin
        repeat ($urandom_range(0, LANE_LATENCY)) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        expected_q.delete();
        resets++;
        rst_n = 1'b1;
      end
      if (quad % 500 == 499) begin
        // Let the pipeline drain before the table changes under it
        repeat (LANE_LATENCY + 8) @(negedge clk);
        for (int index = 0; index < LAYER_LIMIT; index++) begin
          if (index != 7) random_layer(index, $urandom_range(0, 1) != 0);
        end
      end
      random_quad();
    end

    repeat (LANE_LATENCY + 8) @(negedge clk);
    if (expected_q.size() != 0) fail($sformatf("%0d pixels never came out", expected_q.size()));

    $display("  samples %0d, hits %0d (cylinder near side %0d, far side %0d)", samples, hits,
             cylinder_hits[0], cylinder_hits[1]);
    $display("  largest texel coordinate error %f texel", worst_position);
    $display("  ill-conditioned hits %0d with a wider tolerance, largest error there %f texel",
             widened, worst_widened);
    $display("  levels accepted within 1/8 of a boundary %0d, hits accepted at an edge %0d",
             level_accepts, edge_accepts);
    $display("  levels accepted in quads with an ill-conditioned pixel %0d", unstable_accepts);
    $display("  level clamps low %0d high %0d, edge clamps %0d, parallel %0d, behind %0d",
             level_clamps_low, level_clamps_high, edge_clamps, misses_parallel, misses_behind);
    $display("  derivatives wrapped at a cylinder seam %0d, resets in traffic %0d", seam_wraps,
             resets);
    for (int level = 0; level < LEVEL_LIMIT; level++) begin
      if (level_seen[level] != 0) $display("  level %0d: %0d hits", level, level_seen[level]);
    end
    if (errors == 0 && hits > 1000 && misses_parallel > 0 && misses_behind > 0 &&
        level_clamps_low > 0 && level_clamps_high > 0 && edge_clamps > 0 && seam_wraps > 0 &&
        cylinder_hits[0] > 0 && cylinder_hits[1] > 0) begin
      $display("PASS: tb_slv_lane");
    end else begin
      $display("FAIL: tb_slv_lane, %0d errors", errors);
      $error("tb_slv_lane failed");
    end
    $finish;
  end

endmodule
