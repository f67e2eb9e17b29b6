// =============================================================================
// tb_binner.sv : cell binner against a double-precision listing model
// =============================================================================

`timescale 1ns / 1ps

module tb_binner #(
    parameter int unsigned LANES = 4,
    parameter int unsigned BUILD_LAYERS = 16
);
  import slv_pkg::*;

  localparam int unsigned LAYERS = 16;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam real MARGIN = 1.0 / 1024.0;
  localparam real NEAR = 1.0 / 1024.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  slv_cfg_t                                         cfg;
  logic                                             frame_start;
  logic                                             ready;
  logic             [     SLICE_W-1:0]              ready_slice;
  logic                                             ready_bank;
  logic             [       SLICE_W:0]              rows_loaded;
  logic                                             grid_read;
  logic             [     SLICE_W-1:0]              grid_slice;
  logic             [GRID_POINT_W-1:0]              grid_point;
  slv_ray_t         [             1:0]              grid_corner;
  logic                                             table_read;
  logic                                             table_bank;
  logic             [     LAYER_W-1:0]              table_layer;
  slv_table_entry_t                                 table_entry;
  logic             [             1:0]              bank_valid;
  logic             [             1:0][SLICE_W-1:0] bank_slice;
  logic             [             1:0][   CELL_W:0] bank_listed;
  logic                                             release_pulse;
  logic                                             release_bank;
  logic                                             list_read;
  logic                                             list_bank;
  logic             [      CELL_W-1:0]              list_cell;
  slv_cell_list_t                                   cell_list;
  logic             [             3:0]              drops;

  slv_binner #(
      .EYE          (0),
      .MAX_LAYERS   (BUILD_LAYERS),
      .LANES_PER_EYE(LANES)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cdc_eye_active            (cfg),
      .frame_eye_frame_start     (frame_start),
      .setup_binner_ready        (ready),
      .setup_binner_slice        (ready_slice),
      .setup_binner_bank         (ready_bank),
      .grid_binner_rows_loaded   (rows_loaded),
      .binner_grid_read          (grid_read),
      .binner_grid_slice         (grid_slice),
      .binner_grid_point         (grid_point),
      .grid_binner_corner        (grid_corner),
      .binner_table_read         (table_read),
      .binner_table_bank         (table_bank),
      .binner_table_layer        (table_layer),
      .table_binner_entry        (table_entry),
      .binner_raygen_bank_valid  (bank_valid),
      .binner_raygen_bank_slice  (bank_slice),
      .binner_raygen_bank_listed (bank_listed),
      .raygen_binner_release     (release_pulse),
      .raygen_binner_release_bank(release_bank),
      .raygen_binner_read        (list_read),
      .raygen_binner_bank        (list_bank),
      .raygen_binner_cell        (list_cell),
      .binner_raygen_cell_list   (cell_list),
      .binner_event_drops        (drops)
  );

  // ---------------------------------------------------------------------------
  // Numbers
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // FP32 conversions by hand, because some simulators reinterpret shortreal bits
  function automatic fp32_t to_fp(real value);
    logic [63:0] bits;
    logic [52:0] mantissa;
    logic [23:0] kept;
    logic [28:0] rest;
    int          exponent;
    bits = $realtobits(value);
    if (bits[62:52] == '0) return FP32_ZERO;
    exponent = int'(bits[62:52]) - 1023 + 127;
    if (exponent <= 0) return FP32_ZERO;
    mantissa = {1'b1, bits[51:0]};
    kept = mantissa[52:29];
    rest = mantissa[28:0];
    if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) kept = kept + 24'd1;
    if (kept == '0) begin
      kept = 24'h80_0000;
      exponent++;
    end
    return {bits[63], 8'(exponent), kept[22:0]};
  endfunction

  function automatic real from_fp(fp32_t value);
    real magnitude;
    int  exponent;
    if (value[30:23] == '0) return 0.0;
    magnitude = 1.0 + real'(value[22:0]) / 8388608.0;
    exponent  = int'(value[30:23]) - 127;
    for (int step = 0; step < exponent; step++) magnitude = magnitude * 2.0;
    for (int step = 0; step > exponent; step--) magnitude = magnitude / 2.0;
    return value[31] ? -magnitude : magnitude;
  endfunction

  function automatic real round_fp(real value);
    return from_fp(to_fp(value));
  endfunction

  function automatic real random_real(real low, real high);
    return low + (high - low) * real'($urandom) / 4294967295.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scene: grid and layers
  // ---------------------------------------------------------------------------
  int unsigned width = 256;
  int unsigned height = 128;
  real         grid_x       [    64] [64];
  real         grid_y       [    64] [64];

  // Eye-from-layer: axes X, Y, Z and origin O in eye space, FP32 values
  real         axis         [LAYERS] [ 4] [3];
  real         size_w       [LAYERS];
  real         size_h       [LAYERS];
  bit          enabled      [LAYERS];
  bit          opaque       [LAYERS];
  bit          cylinder     [LAYERS];
  real         aspect       [LAYERS];

  // Layers whose eye, in layer space, moves by a step at every slice
  bit          moving       [LAYERS];
  real         move_base    [LAYERS] [ 3];
  real         move_step    [LAYERS] [ 3];

  // Barrel-distorted tangents, about 90 degrees across
  task automatic make_grid(real strength);
    for (int j = 0; j <= height / 32; j++) begin
      for (int i = 0; i <= width / 32; i++) begin
        real u;
        real v;
        real scale;
        u = (real'(i) * 32.0 - real'(width) / 2.0) / (real'(width) / 2.0);
        v = (real'(height) / 2.0 - real'(j) * 32.0) / (real'(width) / 2.0);
        scale = 1.0 + strength * (u * u + v * v);
        grid_x[j][i] = round_fp(u * scale);
        grid_y[j][i] = round_fp(v * scale);
      end
    end
  endtask

  // Layer from yaw, pitch and roll, origin and size
  task automatic place_layer(int layer, real yaw, real pitch, real roll, real ox, real oy, real oz,
                             real w, real h, bit is_opaque);
    real m  [3][3];
    real cy;
    real sy;
    real cp;
    real sp;
    real cr;
    real sr;
    cy = $cos(yaw);
    sy = $sin(yaw);
    cp = $cos(pitch);
    sp = $sin(pitch);
    cr = $cos(roll);
    sr = $sin(roll);
    // R = Ry(yaw) Rx(pitch) Rz(roll), columns are the layer axes
    m[0][0] = cy * cr + sy * sp * sr;
    m[0][1] = -cy * sr + sy * sp * cr;
    m[0][2] = sy * cp;
    m[1][0] = cp * sr;
    m[1][1] = cp * cr;
    m[1][2] = -sp;
    m[2][0] = -sy * cr + cy * sp * sr;
    m[2][1] = sy * sr + cy * sp * cr;
    m[2][2] = cy * cp;
    for (int column = 0; column < 3; column++) begin
      for (int row = 0; row < 3; row++) axis[layer][column][row] = round_fp(m[row][column]);
    end
    axis[layer][3][0] = round_fp(ox);
    axis[layer][3][1] = round_fp(oy);
    axis[layer][3][2] = round_fp(oz);
    size_w[layer]     = round_fp(w);
    size_h[layer]     = round_fp(h);
    enabled[layer]    = 1'b1;
    opaque[layer]     = is_opaque;
    cylinder[layer]   = 1'b0;
  endtask

  task automatic clear_layers();
    for (int layer = 0; layer < LAYERS; layer++) begin
      enabled[layer]  = 1'b0;
      opaque[layer]   = 1'b0;
      cylinder[layer] = 1'b0;
      aspect[layer]   = 1.0;
      moving[layer]   = 1'b0;
    end
  endtask

  task automatic load_cfg();
    cfg = '0;
    cfg.general.width = COORD_W'(width);
    cfg.general.height = COORD_W'(height);
    for (int layer = 0; layer < LAYERS; layer++) begin
      cfg.layer[layer].enable    = enabled[layer];
      cfg.layer[layer].eye_mask  = 2'b01;
      cfg.layer[layer].cylinder  = cylinder[layer];
      cfg.layer[layer].use_alpha = !opaque[layer];
      cfg.layer[layer].size_a    = to_fp(size_w[layer]);
      cfg.layer[layer].size_b    = to_fp(size_h[layer]);
      cfg.layer[layer].size_c    = to_fp(aspect[layer]);
    end
    // Entries beyond the build are ignored by the binner
    for (int layer = BUILD_LAYERS; layer < LAYERS; layer++) enabled[layer] = 1'b0;
    // A layer for the other eye only is never listed here
    if (!enabled[15]) begin
      cfg.layer[15].enable   = 1'b1;
      cfg.layer[15].eye_mask = 2'b10;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Grid and table models, one cycle after the read
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (grid_read) begin
      for (int row = 0; row < 2; row++) begin
        grid_corner[row].x <= to_fp(grid_x[grid_slice+row][grid_point]);
        grid_corner[row].y <= to_fp(grid_y[grid_slice+row][grid_point]);
      end
    end
    if (table_read) begin
      for (int row = 0; row < 3; row++) begin
        for (int column = 0; column < 4; column++) begin
          table_entry.bound[row][column] <= to_fp(axis[table_layer][column][row]);
        end
      end
      table_entry.xform <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference geometry
  // ---------------------------------------------------------------------------
  // Tangent-plane hit of ray (tx, ty, -1) on a quad, in front of the near plane
  // Ray (tx, ty, -1) in the cylinder's layer space: eye e and direction d
  function automatic void cylinder_ray(int layer, real tx, real ty, output real e[3],
                                       output real d[3]);
    for (int k = 0; k < 3; k++) begin
      d[k] = axis[layer][k][0] * tx + axis[layer][k][1] * ty - axis[layer][k][2];
      e[k] = -(axis[layer][k][0] * axis[layer][3][0] + axis[layer][k][1] * axis[layer][3][1] +
               axis[layer][k][2] * axis[layer][3][2]);
    end
  endfunction

  // Inside by the margin of the listing rule, and far enough from its
  // threshold that rounding cannot move the eye across it
  function automatic real eye_distance_squared(int layer);
    real e[3];
    real d[3];
    cylinder_ray(layer, 0.0, 0.0, e, d);
    return e[0] * e[0] + e[2] * e[2];
  endfunction

  function automatic bit eye_inside(int layer);
    real radius_squared;
    radius_squared = size_w[layer] * size_w[layer];
    return eye_distance_squared(layer) < (1.0 - 1.0 / 1024.0) * radius_squared;
  endfunction

  function automatic bit eye_inside_sure(int layer);
    real radius_squared;
    radius_squared = size_w[layer] * size_w[layer];
    return eye_distance_squared(layer) < (1.0 - 1.0 / 1024.0 - 1.0 / 1048576.0) * radius_squared;
  endfunction

  // The first root in front that lands inside the arc and its height
  function automatic bit cylinder_hit(int layer, real tx, real ty);
    real e[3];
    real d[3];
    real a;
    real b;
    real c;
    real disc;
    real half_height;
    cylinder_ray(layer, tx, ty, e, d);
    a = d[0] * d[0] + d[2] * d[2];
    b = e[0] * d[0] + e[2] * d[2];
    c = e[0] * e[0] + e[2] * e[2] - size_w[layer] * size_w[layer];
    disc = b * b - a * c;
    if (a == 0.0 || disc < 0.0) return 1'b0;
    half_height = size_w[layer] * size_h[layer] / aspect[layer] / 2.0;
    for (int root = 0; root < 2; root++) begin
      real t;
      real angle;
      real height;
      t = (root == 0) ? (-b - $sqrt(disc)) / a : (-b + $sqrt(disc)) / a;
      // The ray's eye-space depth is t, and the listing rule holds from the near plane on
      if (t < NEAR) continue;
      angle  = $atan2(e[0] + t * d[0], -(e[2] + t * d[2]));
      height = e[1] + t * d[1];
      if (angle >= -size_h[layer] / 2.0 && angle <= size_h[layer] / 2.0 &&
          height >= -half_height && height <= half_height) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Seen from inside: the corner rays' angle range and the height range of
  // their far hits and of their crossings of the plane that touches the
  // cylinder at corner 0's hit, grown by twice the margin, miss the arc
  function automatic bit cylinder_apart(int layer, real corner_x[4], real corner_y[4]);
    real e[3];
    real d[4][3];
    real hit_x[4];
    real hit_z[4];
    real angle[4];
    real height[4];
    real low;
    real high;
    real height_low;
    real height_high;
    real half_height;
    real limit;
    real radius_squared;
    real plane_offset;
    if (!eye_inside_sure(layer)) return 1'b0;
    radius_squared = size_w[layer] * size_w[layer];
    for (int k = 0; k < 4; k++) begin
      real a;
      real b;
      real c;
      real t;
      cylinder_ray(layer, corner_x[k], corner_y[k], e, d[k]);
      a = d[k][0] * d[k][0] + d[k][2] * d[k][2];
      b = e[0] * d[k][0] + e[2] * d[k][2];
      c = e[0] * e[0] + e[2] * e[2] - radius_squared;
      t = (-b + $sqrt(b * b - a * c)) / a;
      hit_x[k] = e[0] + t * d[k][0];
      hit_z[k] = e[2] + t * d[k][2];
      angle[k] = $atan2(hit_x[k], -hit_z[k]);
      height[k] = e[1] + t * d[k][1];
    end
    low = angle[0];
    high = angle[0];
    height_low = height[0];
    height_high = height[0];
    plane_offset = radius_squared - hit_x[0] * e[0] - hit_z[0] * e[2];
    for (int k = 1; k < 4; k++) begin
      real normal;
      real crossing;
      if (angle[k] < low) low = angle[k];
      if (angle[k] > high) high = angle[k];
      if (height[k] < height_low) height_low = height[k];
      if (height[k] > height_high) height_high = height[k];
      // A ray nearly along the plane may be listed by rounding
      normal = hit_x[0] * d[k][0] + hit_z[0] * d[k][2];
      if (normal <= 1.0e-6 * size_w[layer] * $sqrt(d[k][0] * d[k][0] + d[k][2] * d[k][2])) begin
        return 1'b0;
      end
      crossing = e[1] + plane_offset * d[k][1] / normal;
      if (crossing < height_low) height_low = crossing;
      if (crossing > height_high) height_high = crossing;
    end
    half_height = size_w[layer] * size_h[layer] / aspect[layer] / 2.0;
    limit = size_h[layer] / 2.0 + 2.0 * MARGIN;
    if (height_low > half_height + 2.0 * MARGIN || height_high < -half_height - 2.0 * MARGIN) begin
      return 1'b1;
    end
    if (high - low <= 3.14159265358979) begin
      return (low > limit) || (high < -limit);
    end
    // Range through the back of the arc: the smallest positive angle up to the
    // largest negative one
    begin
      real positive_low;
      real negative_high;
      positive_low  = 10.0;
      negative_high = -10.0;
      for (int k = 0; k < 4; k++) begin
        if (angle[k] >= 0.0 && angle[k] < positive_low) positive_low = angle[k];
        if (angle[k] < 0.0 && angle[k] > negative_high) negative_high = angle[k];
      end
      return (positive_low > limit) && (negative_high < -limit);
    end
  endfunction

  // Box around the arc in the cylinder's layer space, then its tangent-plane
  // bound after clipping at the near plane; false when no part is in front
  function automatic bit cylinder_bound(int layer, output real bound_x0, output real bound_x1,
                                        output real bound_y0, output real bound_y1);
    real radius;
    real alpha;
    real half_x;
    real half_y;
    real near_z;
    real far_z;
    real vertex [8] [3];
    bit  front  [8];
    bit  any;
    radius   = size_w[layer];
    alpha    = size_h[layer] / 2.0;
    half_x   = radius * ((alpha < 1.0) ? alpha : 1.0);
    half_y   = radius * alpha / aspect[layer];
    near_z   = -radius;
    far_z    = radius * ((alpha * alpha / 2.0 - 1.0 < 1.0) ? alpha * alpha / 2.0 - 1.0 : 1.0);
    bound_x0 = 1.0e30;
    bound_x1 = -1.0e30;
    bound_y0 = 1.0e30;
    bound_y1 = -1.0e30;
    any      = 1'b0;
    for (int v = 0; v < 8; v++) begin
      real x;
      real y;
      real z;
      x = (v & 1) ? half_x : -half_x;
      y = (v & 2) ? half_y : -half_y;
      z = (v & 4) ? far_z : near_z;
      for (int k = 0; k < 3; k++) begin
        vertex[v][k] = axis[layer][3][k] + x * axis[layer][0][k] + y * axis[layer][1][k] +
            z * axis[layer][2][k];
      end
      front[v] = vertex[v][2] <= -NEAR;
    end
    for (int v = 0; v < 8; v++) begin
      if (front[v]) begin
        add_bound_point(vertex[v][0] / -vertex[v][2], vertex[v][1] / -vertex[v][2], bound_x0,
                        bound_x1, bound_y0, bound_y1);
        any = 1'b1;
      end
      // Edges to the vertices that differ in one coordinate
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        int w;
        w = v | (1 << bit_index);
        if (w != v && front[v] != front[w]) begin
          real fraction;
          fraction = (vertex[v][2] + NEAR) / (vertex[v][2] - vertex[w][2]);
          add_bound_point((vertex[v][0] + fraction * (vertex[w][0] - vertex[v][0])) / NEAR,
                          (vertex[v][1] + fraction * (vertex[w][1] - vertex[v][1])) / NEAR,
                          bound_x0, bound_x1, bound_y0, bound_y1);
        end
      end
    end
    return any;
  endfunction

  function automatic void add_bound_point(real x, real y, inout real x0, inout real x1,
                                          inout real y0, inout real y1);
    if (x > 128.0) x = 128.0;
    if (x < -128.0) x = -128.0;
    if (y > 128.0) y = 128.0;
    if (y < -128.0) y = -128.0;
    if (x < x0) x0 = x;
    if (x > x1) x1 = x;
    if (y < y0) y0 = y;
    if (y > y1) y1 = y;
  endfunction

  // The box test separates the cylinder from the ungrown cell box by more
  // than twice the margin
  function automatic bit cylinder_box_apart(int layer, real x0, real x1, real y0, real y1);
    real bound_x0;
    real bound_x1;
    real bound_y0;
    real bound_y1;
    if (!cylinder_bound(layer, bound_x0, bound_x1, bound_y0, bound_y1)) return 1'b1;
    return (bound_x0 > x1 + 2.0 * MARGIN) || (bound_x1 < x0 - 2.0 * MARGIN) ||
           (bound_y0 > y1 + 2.0 * MARGIN) || (bound_y1 < y0 - 2.0 * MARGIN);
  endfunction

  function automatic bit quad_hit(int layer, real tx, real ty);
    real d[3];
    real n[3];
    real o[3];
    real denominator;
    real t;
    real hit[3];
    real u;
    real v;
    d = '{tx, ty, -1.0};
    for (int k = 0; k < 3; k++) begin
      n[k] = axis[layer][2][k];
      o[k] = axis[layer][3][k];
    end
    denominator = n[0] * d[0] + n[1] * d[1] + n[2] * d[2];
    if (denominator == 0.0) return 1'b0;
    t = (n[0] * o[0] + n[1] * o[1] + n[2] * o[2]) / denominator;
    if (t <= 0.0) return 1'b0;
    for (int k = 0; k < 3; k++) hit[k] = t * d[k] - o[k];
    if (t * d[2] > -NEAR) return 1'b0;
    u = hit[0] * axis[layer][0][0] + hit[1] * axis[layer][0][1] + hit[2] * axis[layer][0][2];
    v = hit[0] * axis[layer][1][0] + hit[1] * axis[layer][1][1] + hit[2] * axis[layer][1][2];
    return (u >= -size_w[layer] / 2.0) && (u <= size_w[layer] / 2.0) &&
           (v >= -size_h[layer] / 2.0) && (v <= size_h[layer] / 2.0);
  endfunction

  // Projected polygon of a quad clipped at the near plane
  real polygon_x[8];
  real polygon_y[8];
  int polygon_size;

  task automatic project_quad(int layer);
    real corner[4][3];
    real sx[4];
    real sy[4];
    sx = '{-0.5, 0.5, 0.5, -0.5};
    sy = '{0.5, 0.5, -0.5, -0.5};
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < 3; k++) begin
        corner[c][k] = axis[layer][3][k] + sx[c] * size_w[layer] * axis[layer][0][k] +
                       sy[c] * size_h[layer] * axis[layer][1][k];
      end
    end
    polygon_size = 0;
    for (int c = 0; c < 4; c++) begin
      int next;
      bit front_this;
      bit front_next;
      next = (c + 1) % 4;
      front_this = corner[c][2] <= -NEAR;
      front_next = corner[next][2] <= -NEAR;
      if (front_this) begin
        polygon_x[polygon_size] = corner[c][0] / -corner[c][2];
        polygon_y[polygon_size] = corner[c][1] / -corner[c][2];
        polygon_size++;
      end
      if (front_this != front_next) begin
        real s;
        s = (corner[c][2] + NEAR) / (corner[c][2] - corner[next][2]);
        polygon_x[polygon_size] = (corner[c][0] + s * (corner[next][0] - corner[c][0])) / NEAR;
        polygon_y[polygon_size] = (corner[c][1] + s * (corner[next][1] - corner[c][1])) / NEAR;
        polygon_size++;
      end
    end
  endtask

  function automatic real point_segment(real px, real py, real ax, real ay, real bx, real by);
    real dx;
    real dy;
    real length;
    real s;
    real ex;
    real ey;
    dx = bx - ax;
    dy = by - ay;
    length = dx * dx + dy * dy;
    s = (length == 0.0) ? 0.0 : ((px - ax) * dx + (py - ay) * dy) / length;
    if (s < 0.0) s = 0.0;
    if (s > 1.0) s = 1.0;
    ex = ax + s * dx - px;
    ey = ay + s * dy - py;
    return $sqrt(ex * ex + ey * ey);
  endfunction

  // Euclidean gap between the projected polygon and a box, zero on overlap
  function automatic real polygon_gap(real x0, real x1, real y0, real y1);
    real box_x [4];
    real box_y [4];
    real gap;
    bit  apart;
    if (polygon_size == 0) return 1.0e9;
    box_x = '{x0, x1, x1, x0};
    box_y = '{y0, y0, y1, y1};
    // Separating axes: box sides and polygon edges
    apart = 1'b1;
    begin
      real pmin_x;
      real pmax_x;
      real pmin_y;
      real pmax_y;
      pmin_x = polygon_x[0];
      pmax_x = polygon_x[0];
      pmin_y = polygon_y[0];
      pmax_y = polygon_y[0];
      for (int v = 1; v < polygon_size; v++) begin
        if (polygon_x[v] < pmin_x) pmin_x = polygon_x[v];
        if (polygon_x[v] > pmax_x) pmax_x = polygon_x[v];
        if (polygon_y[v] < pmin_y) pmin_y = polygon_y[v];
        if (polygon_y[v] > pmax_y) pmax_y = polygon_y[v];
      end
      apart = (pmax_x < x0) || (pmin_x > x1) || (pmax_y < y0) || (pmin_y > y1);
    end
    if (!apart) begin
      for (int v = 0; v < polygon_size; v++) begin
        int  w;
        real nx;
        real ny;
        real box_low;
        real box_high;
        real poly_low;
        real poly_high;
        w = (v + 1) % polygon_size;
        nx = polygon_y[w] - polygon_y[v];
        ny = polygon_x[v] - polygon_x[w];
        box_low = 1.0e30;
        box_high = -1.0e30;
        poly_low = 1.0e30;
        poly_high = -1.0e30;
        for (int k = 0; k < 4; k++) begin
          real p;
          p = nx * box_x[k] + ny * box_y[k];
          if (p < box_low) box_low = p;
          if (p > box_high) box_high = p;
        end
        for (int k = 0; k < polygon_size; k++) begin
          real p;
          p = nx * polygon_x[k] + ny * polygon_y[k];
          if (p < poly_low) poly_low = p;
          if (p > poly_high) poly_high = p;
        end
        if (box_high < poly_low || box_low > poly_high) apart = 1'b1;
      end
    end
    if (!apart) return 0.0;
    gap = 1.0e30;
    for (int v = 0; v < polygon_size; v++) begin
      int w;
      w = (v + 1) % polygon_size;
      for (int k = 0; k < 4; k++) begin
        real g;
        g = point_segment(box_x[k], box_y[k], polygon_x[v], polygon_y[v], polygon_x[w],
                          polygon_y[w]);
        if (g < gap) gap = g;
        g = point_segment(polygon_x[v], polygon_y[v], box_x[k], box_y[k], box_x[(k+1)%4],
                          box_y[(k+1)%4]);
        if (g < gap) gap = g;
      end
    end
    return gap;
  endfunction

  // Every corner of the box inside the projected polygon, either winding
  function automatic bit box_inside(real x0, real x1, real y0, real y1);
    real box_x[4];
    real box_y[4];
    bit positive;
    bit negative;
    if (polygon_size < 3) return 1'b0;
    box_x = '{x0, x1, x1, x0};
    box_y = '{y0, y0, y1, y1};
    positive = 1'b0;
    negative = 1'b0;
    for (int v = 0; v < polygon_size; v++) begin
      int w;
      w = (v + 1) % polygon_size;
      for (int k = 0; k < 4; k++) begin
        real winding;
        winding = (polygon_x[w] - polygon_x[v]) * (box_y[k] - polygon_y[v]) -
                (polygon_y[w] - polygon_y[v]) * (box_x[k] - polygon_x[v]);
        if (winding > 0.0) positive = 1'b1;
        if (winding <= 0.0) negative = 1'b1;
      end
    end
    return !(positive && negative);
  endfunction

  // ---------------------------------------------------------------------------
  // Cell check
  // ---------------------------------------------------------------------------
  int          left_lane          [LAYERS];
  bit          left_kept          [LAYERS];
  int unsigned cells_checked = 0;
  int unsigned must_total = 0;
  int unsigned mustnot_total = 0;
  int unsigned drops_total = 0;
  int unsigned tight_cells = 0;
  int unsigned outside_listed = 0;
  int unsigned outside_empty = 0;
  int unsigned outside_hit = 0;
  int unsigned rim_cells = 0;
  int unsigned rim_listed = 0;
  int unsigned rim_hit = 0;
  bit          rim_count = 1'b0;
  int unsigned outside_scenes;

  task automatic check_cell(int unsigned slice, int unsigned cell_index, slv_cell_list_t list,
                            int unsigned dropped);
    bit must[LAYERS];
    bit mustnot[LAYERS];
    bit covers[LAYERS];
    bit covers_sure[LAYERS];
    bit kept[LAYERS];
    int kept_count;
    int kept_lowest;
    int must_count;
    int possible;
    real corner_x[4];
    real corner_y[4];
    real x0;
    real x1;
    real y0;
    real y1;

    corner_x = '{
        grid_x[slice][cell_index],
        grid_x[slice][cell_index+1],
        grid_x[slice+1][cell_index],
        grid_x[slice+1][cell_index+1]
    };
    corner_y = '{
        grid_y[slice][cell_index],
        grid_y[slice][cell_index+1],
        grid_y[slice+1][cell_index],
        grid_y[slice+1][cell_index+1]
    };
    x0 = corner_x[0];
    x1 = corner_x[0];
    y0 = corner_y[0];
    y1 = corner_y[0];
    for (int k = 1; k < 4; k++) begin
      if (corner_x[k] < x0) x0 = corner_x[k];
      if (corner_x[k] > x1) x1 = corner_x[k];
      if (corner_y[k] < y0) y0 = corner_y[k];
      if (corner_y[k] > y1) y1 = corner_y[k];
    end

    for (int layer = 0; layer < LAYERS; layer++) begin
      must[layer] = 1'b0;
      mustnot[layer] = !enabled[layer];
      covers[layer] = 1'b0;
      covers_sure[layer] = 1'b0;
      if (!enabled[layer]) continue;
      if (cylinder[layer]) begin
        for (int r = 0; r < 32 && !must[layer]; r++) begin
          for (int c = 0; c < 32; c++) begin
            real a;
            real b;
            a = (real'(c) + 0.5) / 32.0;
            b = (real'(r) + 0.5) / 32.0;
            if (cylinder_hit(
                    layer,
                    (1 - a) * (1 - b) * corner_x[0] + a * (1 - b) * corner_x[1] +
                                    (1 - a) * b * corner_x[2] + a * b * corner_x[3],
                    (1 - a) * (1 - b) * corner_y[0] + a * (1 - b) * corner_y[1] +
                                    (1 - a) * b * corner_y[2] + a * b * corner_y[3]
                )) begin
              must[layer] = 1'b1;
              break;
            end
          end
        end
        mustnot[layer] = cylinder_box_apart(layer, x0, x1, y0, y1) ||
            cylinder_apart(layer, corner_x, corner_y);
        if (must[layer] && mustnot[layer]) begin
          $error("model: cylinder %0d both hit and apart in cell %0d", layer, cell_index);
          errors++;
        end
        continue;
      end
      // Every pixel centre of the cell
      for (int r = 0; r < 32 && !must[layer]; r++) begin
        for (int c = 0; c < 32; c++) begin
          real a;
          real b;
          real tx;
          real ty;
          a = (real'(c) + 0.5) / 32.0;
          b = (real'(r) + 0.5) / 32.0;
          tx = (1 - a) * (1 - b) * corner_x[0] + a * (1 - b) * corner_x[1] +
               (1 - a) * b * corner_x[2] + a * b * corner_x[3];
          ty = (1 - a) * (1 - b) * corner_y[0] + a * (1 - b) * corner_y[1] +
               (1 - a) * b * corner_y[2] + a * b * corner_y[3];
          if (quad_hit(layer, tx, ty)) begin
            must[layer] = 1'b1;
            break;
          end
        end
      end
      project_quad(layer);
      mustnot[layer] = polygon_gap(x0, x1, y0, y1) > 2.0 * MARGIN;
      // Culling: the corner box grown by the margin inside the projection, so
      // possible with no margin and sure with twice the margin
      if (opaque[layer]) begin
        covers[layer] = box_inside(x0, x1, y0, y1);
        covers_sure[layer] =
            box_inside(x0 - 2.0 * MARGIN, x1 + 2.0 * MARGIN, y0 - 2.0 * MARGIN, y1 + 2.0 * MARGIN);
      end
      if (must[layer] && mustnot[layer]) begin
        $error("model: layer %0d both hit and apart in cell %0d", layer, cell_index);
      end
    end

    // Kept layers from the list
    for (int layer = 0; layer < LAYERS; layer++) kept[layer] = 1'b0;
    kept_count  = 0;
    kept_lowest = LAYERS;
    for (int pass = 0; pass < 2; pass++) begin
      for (int lane = 0; lane < LANE_LIMIT; lane++) begin
        if (list.job[pass][lane].valid) begin
          int layer;
          layer = list.job[pass][lane].layer;
          if (lane >= LANES || (pass == 1 && !list.two_pass)) begin
            $error("cell %0d: job in pass %0d lane %0d outside the build", cell_index, pass, lane);
            errors++;
          end
          if (kept[layer]) begin
            $error("cell %0d: layer %0d listed twice", cell_index, layer);
            errors++;
          end
          kept[layer] = 1'b1;
          kept_count++;
          if (layer < kept_lowest) kept_lowest = layer;
        end
      end
    end

    // Tightness of the box test: listings of cylinders seen from outside that
    // no pixel centre hits
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (enabled[layer] && cylinder[layer] && !eye_inside(layer)) begin
        if (must[layer]) outside_hit++;
        if (kept[layer]) begin
          outside_listed++;
          if (!must[layer]) outside_empty++;
        end
      end
    end

    // Tightness of the range test for the wall seen from above its rim
    if (rim_count) begin
      rim_cells++;
      if (must[0]) rim_hit++;
      if (kept[0]) rim_listed++;
    end

    must_count = 0;
    possible   = 0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      bit culled;
      bit culled_sure;
      culled = 1'b0;
      culled_sure = 1'b0;
      // A listed opaque quad culls whether it is kept or dropped. A layer
      // that may be listed may cull, and one that is kept or hit does.
      for (int above = layer + 1; above < LAYERS; above++) begin
        if ((kept[above] || !mustnot[above]) && covers[above]) culled = 1'b1;
        if ((kept[above] || must[above]) && covers_sure[above]) culled_sure = 1'b1;
      end
      if (must[layer]) must_total++;
      if (mustnot[layer] && enabled[layer]) mustnot_total++;
      if (kept[layer] && mustnot[layer]) begin
        $error("cell %0d slice %0d: layer %0d listed, but lies apart from the cell", cell_index,
               slice, layer);
        errors++;
        project_quad(layer);
        $display("  box x %f..%f y %f..%f gap %f", x0, x1, y0, y1, polygon_gap(x0, x1, y0, y1));
        for (int v = 0; v < polygon_size; v++)
        $display("  vertex %f %f", polygon_x[v], polygon_y[v]);
      end
      if (must[layer] && !kept[layer] && !culled) begin
        if (dropped == 0 || layer > kept_lowest) begin
          $error("cell %0d slice %0d: layer %0d is hit, yet neither listed nor dropped",
                 cell_index, slice, layer);
          errors++;
        end
      end
      if (must[layer] && !culled) must_count++;
      if (!mustnot[layer] && !culled_sure) possible++;
    end
    if (dropped > 0 && kept_count != 4) begin
      $error("cell %0d: %0d drops with %0d kept", cell_index, dropped, kept_count);
      errors++;
    end
    if (must_count > kept_count + dropped || kept_count + dropped > possible) begin
      $error("cell %0d slice %0d: %0d kept and %0d dropped, model allows %0d to %0d", cell_index,
             slice, kept_count, dropped, must_count, possible);
      errors++;
    end
    if (possible <= 4 && possible < LAYERS) tight_cells++;
    drops_total += dropped;

    // Passes and lanes, from the kept set and the cell to the left
    begin
      int order  [4];
      int count;
      int lane_of[4];
      bit placed [4];
      bit taken  [2] [4];
      count = 0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (kept[layer] && count < 4) begin
          order[count] = layer;
          count++;
        end
      end
      if (list.two_pass != (count > LANES)) begin
        $error("cell %0d: two-pass flag %0d with %0d layers", cell_index, list.two_pass, count);
        errors++;
      end
      for (int p = 0; p < 2; p++) for (int l = 0; l < 4; l++) taken[p][l] = 1'b0;
      for (int rank = 0; rank < count; rank++) begin
        int pass;
        pass = (rank >= LANES) ? 1 : 0;
        placed[rank] = 1'b0;
        if (cell_index != 0 && left_kept[order[rank]] && left_lane[order[rank]] < LANES &&
            !taken[pass][left_lane[order[rank]]]) begin
          lane_of[rank] = left_lane[order[rank]];
          placed[rank] = 1'b1;
          taken[pass][lane_of[rank]] = 1'b1;
        end
      end
      for (int rank = 0; rank < count; rank++) begin
        int pass;
        pass = (rank >= LANES) ? 1 : 0;
        if (!placed[rank]) begin
          for (int lane = LANES - 1; lane >= 0; lane--) begin
            if (!taken[pass][lane]) lane_of[rank] = lane;
          end
          taken[pass][lane_of[rank]] = 1'b1;
        end
        if (!list.job[pass][lane_of[rank]].valid ||
            list.job[pass][lane_of[rank]].layer != order[rank] ||
            list.job[pass][lane_of[rank]].rank != rank) begin
          $error("cell %0d: rank %0d layer %0d expected in pass %0d lane %0d, found %p", cell_index,
                 rank, order[rank], pass, lane_of[rank], list.job[pass][lane_of[rank]]);
          errors++;
        end
      end
      for (int layer = 0; layer < LAYERS; layer++) left_kept[layer] = 1'b0;
      for (int rank = 0; rank < count; rank++) begin
        left_kept[order[rank]] = 1'b1;
        left_lane[order[rank]] = lane_of[rank];
      end
    end
    cells_checked++;
  endtask

  // ---------------------------------------------------------------------------
  // One frame through the binner, lists read as a ray generator would
  // ---------------------------------------------------------------------------
  int unsigned first_cell_latency = 0;
  int unsigned cylinder_first_cell = 0;
  int unsigned worst_first_cell = 0;
  int unsigned worst_cell_cycles = 0;
  int unsigned drop_events = 0;
  int unsigned cell_drops[2][64];
  logic [1:0][CELL_W:0] listed_before = '0;

  // Drops come out in the cycle the cell's listing shows
  always @(posedge clk) begin
    drop_events += drops;
    for (int bank = 0; bank < 2; bank++) begin
      if (bank_listed[bank] != listed_before[bank] && bank_listed[bank] != 0) begin
        cell_drops[bank][bank_listed[bank]-1] = drops;
      end
    end
    listed_before <= bank_listed;
  end

  // Slice jobs offered while the binner still lists the slice before
  int unsigned queued_offers = 0;
  int unsigned queued_frames;
  bit          special_scenes;
  int unsigned hold_rows = 0;
  int unsigned hold_index = 0;
  int          pending_slice = -1;
  int          released_slice = -1;
  int unsigned pending_cycle = 0;
  int unsigned offer_cycle = 0;

  // Slices given up before their last cell, as the ray generator does with a
  // slice whose remaining row pairs have passed
  bit          release_early;
  int unsigned release_frame = 0;
  int unsigned early_releases = 0;
  int unsigned released_writes = 0;
  int unsigned reused_cells = 0;
  bit          bank_released_early [2] = '{1'b0, 1'b0};

  // Cells read before the early release, every third slice read whole
  function automatic int unsigned release_cut(int unsigned slice, int unsigned cells);
    int unsigned step;
    step = 4 * release_frame + slice;
    if (!release_early || step % 3 == 2) return cells;
    return (3 * step) % cells;
  endfunction

  task automatic wait_listed(int unsigned slice, int unsigned cells);
    int unsigned bank;
    bank = slice % 2;
    while (bank_slice[bank] == SLICE_W'(slice) && bank_listed[bank] != (CELL_W + 1)'(cells)) begin
      @(negedge clk);
    end
  endtask

  task automatic offer_slice(int unsigned slice);
    ready = 1'b1;
    ready_slice = SLICE_W'(slice);
    ready_bank = 1'(slice % 2);
    offer_cycle = cycle;
    @(negedge clk);
    ready = 1'b0;
  endtask

  task automatic run_frame(int unsigned queue_gap = 0);
    int unsigned slices;
    int unsigned cells;
    slices = height / 32;
    cells  = width / 32;
    load_cfg();
    @(negedge clk);
    frame_start = 1'b1;
    released_slice = -1;
    @(negedge clk);
    frame_start = 1'b0;
    rows_loaded = (hold_rows != 0) ? 1 : (SLICE_W + 1)'(height / 32 + 1);
    // The setup program takes far longer than this after a frame start
    repeat (100) @(negedge clk);
    for (int unsigned slice = 0; slice < slices; slice++) begin
      int unsigned start;
      int unsigned last_listed_cycle;
      int unsigned bank;
      int unsigned cut;
      bit          reused;
      bank = slice % 2;
      cut = release_cut(slice, cells);
      reused = bank_released_early[bank];
      bank_released_early[bank] = 1'b0;

      // The table model has one bank, so a moving eye waits for the slice before
      if (slice != 0) begin
        bit any_moving;
        any_moving = 1'b0;
        for (int layer = 0; layer < LAYERS; layer++) any_moving |= moving[layer];
        if (any_moving) wait_listed(slice - 1, cells);
      end

      // The table model and the reference both read the moved origin
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (moving[layer]) begin
          real e[3];
          for (int k = 0; k < 3; k++)
          e[k] = move_base[layer][k] + real'(slice) * move_step[layer][k];
          set_eye(layer, e);
        end
      end
      start = cycle;
      if (queue_gap == 0 || slice == 0) offer_slice(slice);
      if (queue_gap != 0 && slice + 1 < slices) begin
        while (pending_slice >= 0) @(negedge clk);
        pending_cycle = offer_cycle + queue_gap;
        pending_slice = slice + 1;
      end
      // Held grid rows keep this slice's job waiting until about the time the
      // next one is offered, from 5 cycles before it to 4 after it in turn, or
      // until hold_rows cycles after it
      if (hold_rows != 0) begin
        if (pending_slice >= 0) begin
          if (hold_index % 11 == 10) begin
            while (pending_slice >= 0) @(negedge clk);
            repeat (hold_rows) @(negedge clk);
          end else begin
            while (cycle + 5 < pending_cycle + hold_index % 11) @(negedge clk);
          end
          hold_index++;
        end else begin
          repeat (hold_rows) @(negedge clk);
        end
        rows_loaded = (SLICE_W + 1)'(slice + 2);
      end
      last_listed_cycle = 0;
      for (int unsigned cell_index = 0; cell_index < cut; cell_index++) begin
        int unsigned guard;
        int unsigned dropped;
        guard = 0;
        while (!(bank_valid[bank] && bank_slice[bank] == slice && bank_listed[bank] > cell_index)) begin
          @(negedge clk);
          guard++;
          if (guard > 20000) begin
            $error("slice %0d cell %0d never listed", slice, cell_index);
            errors++;
            return;
          end
        end
        if (queue_gap != 0 || release_early) begin
          // Latencies are not measured behind a queued job or a slice still listed
        end else if (cell_index == 0) begin
          first_cell_latency = cycle - start;
          if (first_cell_latency > worst_first_cell) worst_first_cell = first_cell_latency;
        end else if (cycle - last_listed_cycle > worst_cell_cycles) begin
          worst_cell_cycles = cycle - last_listed_cycle;
        end
        last_listed_cycle = cycle;
        list_read = 1'b1;
        list_bank = 1'(bank);
        list_cell = CELL_W'(cell_index);
        @(negedge clk);
        list_read = 1'b0;
        dropped   = cell_drops[bank][cell_index];
        check_cell(slice, cell_index, cell_list, dropped);
        if (reused) reused_cells++;
      end

      // A slice given up before any cell is listed is still held first
      if (cut == 0) begin
        int unsigned guard;
        guard = 0;
        while (!(bank_valid[bank] && bank_slice[bank] == slice)) begin
          @(negedge clk);
          guard++;
          if (guard > 20000) begin
            $error("slice %0d never started", slice);
            errors++;
            return;
          end
        end
      end
      if (cut < cells && bank_listed[bank] != (CELL_W + 1)'(cells)) begin
        early_releases++;
        bank_released_early[bank] = 1'b1;
      end
      release_pulse  = 1'b1;
      release_bank   = 1'(bank);
      released_slice = slice;
      @(negedge clk);
      release_pulse = 1'b0;
    end

    // The configuration of the next frame must not reach a slice still listed.
    // The last cell's drops show one cycle after its listing.
    if (release_early) begin
      wait_listed(slices - 1, cells);
      repeat (2) @(negedge clk);
    end
    release_frame++;
  endtask

  // ---------------------------------------------------------------------------
  // Pipeline use
  // ---------------------------------------------------------------------------
  // Cycles in which each pipeline of the binner takes an input, counted from a
  // slice start to the slice's last cell list. The extent unit takes one
  // layer every cycle.
  localparam int unsigned PIPES = 7;
  localparam string PIPE_NAME[PIPES] = '{
      "preparation",
      "extent",
      "range arcs",
      "tangent plane",
      "corner points",
      "cell test",
      "pack"
  };

  bit                      busy_count = 1'b0;
  bit                      busy_window = 1'b0;
  int unsigned             busy_cycles = 0;
  int unsigned             busy_slices = 0;
  int unsigned             pipe_busy          [PIPES];
  logic        [PIPES-1:0] pipe_take;

  assign pipe_take = {
    u_dut.pack_start,
    u_dut.step_valid_q,
    u_dut.point_read_q || u_dut.point_lower_q,
    u_dut.u_cylinder.terms_valid,
    u_dut.u_cylinder.read_pending_q,
    1'b1,
    u_dut.phase_active_q
  };

  task automatic clear_busy();
    busy_cycles = 0;
    busy_slices = 0;
    for (int pipe = 0; pipe < PIPES; pipe++) pipe_busy[pipe] = 0;
  endtask

  task automatic report_busy(string scene);
    $display("pipeline use, %s: %0d slices, %0d cycles", scene, busy_slices, busy_cycles);
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      $display("  %s: %0d cycles, %0.1f%%", PIPE_NAME[pipe], pipe_busy[pipe],
               100.0 * real'(pipe_busy[pipe]) / real'(busy_cycles));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenes
  // ---------------------------------------------------------------------------
  task automatic random_scene(int count, int opaque_percent, int cylinder_percent = 0);
    clear_layers();
    for (int layer = 0; layer < count; layer++) begin
      real distance;
      real yaw;
      real pitch;
      distance = random_real(0.3, 4.0);
      yaw = random_real(-1.2, 1.2);
      pitch = random_real(-0.8, 0.8);
      if ($urandom_range(99) < cylinder_percent) begin
        // Around the eye or off to one side, any arc up to nearly a full turn
        distance = random_real(0.0, 3.0);
        place_layer(layer, random_real(-3.1, 3.1), random_real(-0.3, 0.3), random_real(-0.3, 0.3),
                    distance * $sin(yaw) * $cos(pitch), distance * $sin(pitch), -distance * $cos(yaw
                    ) * $cos(pitch), random_real(0.5, 3.0), random_real(0.3, 6.2), 1'b0);
        cylinder[layer] = 1'b1;
        aspect[layer]   = random_real(0.5, 6.0);
      end else begin
        place_layer(layer, random_real(-3.1, 3.1), random_real(-1.4, 1.4), random_real(-3.1, 3.1),
                    distance * $sin(yaw) * $cos(pitch), distance * $sin(pitch), -distance * $cos(yaw
                    ) * $cos(pitch), random_real(0.05, 1.5), random_real(0.05, 1.5), $urandom_range(
                    99) < opaque_percent);
      end
    end
  endtask

  // Origin O = -R e for an eye at e in layer space, with the axes as the columns of R
  task automatic set_eye(int layer, real e[3]);
    for (int k = 0; k < 3; k++) begin
      axis[layer][3][k] = round_fp(
          -(axis[layer][0][k] * e[0] + axis[layer][1][k] * e[1] + axis[layer][2][k] * e[2]));
    end
  endtask

  task automatic orient_cylinder(int layer, real yaw, real pitch, real roll, real radius,
                                 real angle, real layer_aspect, real ex, real ey, real ez);
    real e[3];
    place_layer(layer, yaw, pitch, roll, 0.0, 0.0, 0.0, radius, angle, 1'b0);
    cylinder[layer] = 1'b1;
    aspect[layer] = round_fp(layer_aspect);
    e = '{ex, ey, ez};
    set_eye(layer, e);
  endtask

  // Cylinder whose eye sits at e in its layer space, the layer turned so that
  // its axis lies ahead of the eye within a given yaw
  task automatic place_cylinder(int layer, real radius, real angle, real layer_aspect, real ex,
                                real ey, real ez, real yaw_spread, real tilt);
    orient_cylinder(layer, -$atan2(ex, ez) + random_real(-yaw_spread, yaw_spread), random_real(
                    -tilt, tilt), random_real(-tilt, tilt), radius, angle, layer_aspect, ex, ey,
                    ez);
  endtask

  // Cylinders seen from outside at random distances, radii, angles and heights
  task automatic outside_scene(int count);
    clear_layers();
    for (int layer = 0; layer < count; layer++) begin
      real radius;
      real angle;
      real layer_aspect;
      real distance;
      real bearing;
      real height;
      radius = random_real(0.2, 3.0);
      angle = random_real(0.05, 6.283);
      layer_aspect = random_real(0.3, 8.0);
      distance = radius *
          (($urandom_range(3) == 0) ? random_real(1.0, 1.05) : random_real(1.05, 4.0));
      bearing = random_real(-3.14159, 3.14159);
      height = radius * angle / layer_aspect * random_real(-0.8, 0.8);
      place_cylinder(layer, radius, angle, layer_aspect, distance * $sin(bearing), height,
                     -distance * $cos(bearing), 0.9, 0.4);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Queued slice jobs
  // ---------------------------------------------------------------------------
  // A display 1,920 pixels wide, whose 60 cells can take the binner longer
  // than the setup program between two slices of one eye. The first frame
  // offers its slices at that program's length, the others up to 500 cycles
  // later.
  task automatic queued_scene(int unsigned frame, output int unsigned gap);
    int unsigned setup_cycles;
    if (!$value$plusargs("setup_cycles=%d", setup_cycles)) setup_cycles = 1045;
    if (frame == 0) begin
      width  = 1920;
      height = 128;
      make_grid(0.1);
    end
    random_scene(BUILD_LAYERS, 20, 30);
    gap = setup_cycles + ((frame == 0) ? 0 : $urandom_range(500));
  endtask

  // ---------------------------------------------------------------------------
  // Full-width slices of sixteen layers
  // ---------------------------------------------------------------------------
  // Sixteen cylinders seen from inside, sixteen random layers and sixteen
  // opaque quads stacked over every cell
  localparam int unsigned BUSY_SCENES = 3;

  task automatic busy_scene(int unsigned scene);
    width  = 1920;
    height = 128;
    make_grid(0.1);
    clear_layers();
    if (scene == 0) begin
      for (int layer = 0; layer < 16; layer++) begin
        place_layer(layer, 0.4 * layer, 0.0, 0.0, 0.05, 0.0, -0.05, 1.0 + 0.1 * layer, 2.0, 1'b0);
        cylinder[layer] = 1'b1;
      end
    end else if (scene == 1) begin
      random_scene(BUILD_LAYERS, 20, 30);
    end else begin
      for (int layer = 0; layer < 16; layer++) begin
        place_layer(layer, 0.0, 0.0, 0.02 * layer, 0.01 * layer, 0.0, -3.0 + 0.1 * layer,
                    0.5 + 0.5 * layer, 0.5 + 0.5 * layer, 1'b1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Extreme layers and grid
  // ---------------------------------------------------------------------------
  // Axes and origin written exactly, with no rounding of a rotation
  task automatic set_axes(int layer, real x_axis[3], real y_axis[3], real z_axis[3], real origin[3],
                          real w, real h);
    for (int k = 0; k < 3; k++) begin
      axis[layer][0][k] = x_axis[k];
      axis[layer][1][k] = y_axis[k];
      axis[layer][2][k] = z_axis[k];
      axis[layer][3][k] = round_fp(origin[k]);
    end
    size_w[layer]   = round_fp(w);
    size_h[layer]   = round_fp(h);
    enabled[layer]  = 1'b1;
    opaque[layer]   = 1'b0;
    cylinder[layer] = 1'b0;
  endtask

  // Tangents spaced evenly up to just inside the fixed-point range, so that
  // the outer cells' bounds grown by the margin pass +-128
  task automatic make_edge_grid(real limit);
    for (int j = 0; j <= height / 32; j++) begin
      for (int i = 0; i <= width / 32; i++) begin
        grid_x[j][i] = round_fp(limit * (2.0 * real'(i) / real'(width / 32) - 1.0));
        grid_y[j][i] = round_fp(limit * (1.0 - 2.0 * real'(j) / real'(height / 32)));
      end
    end
  endtask

  localparam int unsigned EXTREME_SCENES = 4;

  task automatic extreme_scene(int unsigned scene);
    real tiny;
    real far;
    real along_x[3];
    real along_y[3];
    real back_z [3];
    real origin [3];
    tiny = 1.0;
    for (int step = 0; step < 126; step++) tiny = tiny / 2.0;
    far = 1.0;
    for (int step = 0; step < 119; step++) far = far * 2.0;
    along_x = '{1.0, 0.0, 0.0};
    along_y = '{0.0, 1.0, 0.0};
    back_z  = '{0.0, 0.0, -1.0};
    make_grid(0.15);
    case (scene)
      0: begin
        // Sizes of 2^-126 m halve to zero, so every edge of the last quad has
        // zero length. Behind them a quad over every cell and a wide cylinder.
        clear_layers();
        place_layer(0, 0.0, 0.0, 0.0, 0.0, 0.0, -3.0, 8.0, 8.0, 1'b0);
        place_layer(1, 0.2, 0.0, 0.0, 0.3, 0.1, -0.1, 1.5, 5.0, 1'b0);
        cylinder[1] = 1'b1;
        aspect[1]   = 3.0;
        place_layer(2, 0.0, 0.0, 0.0, -0.4, 0.0, -2.0, tiny, 1.0, 1'b0);
        place_layer(3, 0.0, 0.3, 0.0, 0.5, 0.2, -1.5, 1.0, tiny, 1'b0);
        place_layer(4, 0.1, 0.0, 0.2, 0.0, -0.3, -1.0, tiny, tiny, 1'b0);
        place_layer(5, 0.0, 0.0, 0.0, 0.0, 0.0, -2.0, 1.0, tiny, 1'b0);
        cylinder[5] = 1'b1;
      end
      1: begin
        // Quads through the near plane. The first two contain the eye, so
        // their near-plane crossings lie exactly at x = 0 and at y = 0. The
        // others lie 2^119 m to the side, where the crossings scaled by 2^10
        // pass the FP32 range; they are apart from every cell.
        clear_layers();
        place_layer(0, 0.0, 0.0, 0.0, 0.0, 0.0, -3.0, 8.0, 8.0, 1'b0);
        origin = '{0.0, 0.2, -1.0};
        set_axes(1, back_z, along_y, along_x, origin, 4.0, 1.0);
        origin = '{0.1, 0.0, -1.0};
        set_axes(2, along_x, back_z, along_y, origin, 1.0, 4.0);
        origin = '{far, 0.0, -0.5};
        set_axes(3, back_z, along_y, along_x, origin, 2.0, 1.0);
        origin = '{-far, 0.3, -0.5};
        set_axes(4, back_z, along_y, along_x, origin, 2.0, 1.0);
        origin = '{0.2, far, -0.5};
        set_axes(5, along_x, back_z, along_y, origin, 1.0, 2.0);
        origin = '{0.0, -far, -0.5};
        set_axes(6, along_x, back_z, along_y, origin, 1.0, 2.0);
      end
      2: begin
        // Cylinders of more than 2 radians, around the eye and seen from outside
        clear_layers();
        place_layer(0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 2.0, 5.0, 1'b0);
        cylinder[0] = 1'b1;
        aspect[0]   = 4.0;
        place_cylinder(1, 0.5, 2.5, 2.0, 0.0, 0.0, -1.5, 0.3, 0.1);
        place_cylinder(2, 0.8, 6.2, 6.0, 0.3, 0.1, -2.5, 0.3, 0.1);
      end
      3: begin
        // Grid corners at +-(128 - 2^-11), each cell 32 to 64 wide in tangent,
        // with layers that stay within +-128
        make_edge_grid(128.0 - 1.0 / 2048.0);
        clear_layers();
        place_layer(0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 2.0, 6.0, 1'b0);
        cylinder[0] = 1'b1;
        aspect[0]   = 1.0;
        place_layer(1, 0.0, 0.0, 0.0, 0.0, 0.0, -1.0, 8.0, 8.0, 1'b0);
        place_layer(2, 0.0, 0.0, 0.0, 110.0, 0.0, -1.0, 30.0, 10.0, 1'b0);
        place_layer(3, 0.0, 0.0, 0.0, -110.0, 100.0, -1.0, 30.0, 40.0, 1'b0);
        place_layer(4, 0.0, 0.0, 0.0, 0.0, -110.0, -1.0, 60.0, 30.0, 1'b0);
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Quads swept to the limits of their size
  // ---------------------------------------------------------------------------
  // Each frame holds four quads, so that none is dropped, placed by a point on
  // or near an edge, the eye's distance and angle from that point, and the
  // direction in which the eye sees it. A transform accurate to 2^-20 of the
  // eye's distance e from the layer origin moves an edge by more than the
  // margin once e passes 2^10 times the eye's distance from the edge's line,
  // flips the side of the plane once it passes 2^20 times the distance from
  // the plane, and moves the near-plane line by more than the margin once e
  // passes 1 m with the plane within 1/8 m. Draws beyond these are set aside.
  localparam int unsigned SWEEP_SCENES = 64;
  localparam int unsigned SWEEP_QUADS = 4;
  localparam real SWEEP_SIZE_LIMIT = 1048576.0;
  localparam real SWEEP_CONDITION = 1024.0;
  localparam real SWEEP_ACCURACY = 1048576.0;
  localparam real PI = 3.14159265358979;

  // Every draw is kept with +sweep_unbounded
  bit          sweep_unbounded;
  int unsigned sweep_drawn = 0;
  int unsigned sweep_rejected = 0;
  int unsigned sweep_largest = 0;
  real         sweep_grid_limit = 1.2;

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real log_uniform(real low_exponent, real high_exponent);
    return $pow(2.0, random_real(low_exponent, high_exponent));
  endfunction

  function automatic void normalize(inout real v[3]);
    real length;
    length = $sqrt(v[0] * v[0] + v[1] * v[1] + v[2] * v[2]);
    for (int k = 0; k < 3; k++) v[k] = v[k] / length;
  endfunction

  function automatic void cross_product(input real a[3], input real b[3], output real c[3]);
    c[0] = a[1] * b[2] - a[2] * b[1];
    c[1] = a[2] * b[0] - a[0] * b[2];
    c[2] = a[0] * b[1] - a[1] * b[0];
  endfunction

  // Two unit vectors that complete a right-handed frame with v
  function automatic void complete_frame(input real v[3], output real second[3],
                                         output real third[3]);
    real helper[3];
    if (magnitude(v[0]) < 0.6) helper = '{1.0, 0.0, 0.0};
    else helper = '{0.0, 1.0, 0.0};
    cross_product(v, helper, second);
    normalize(second);
    cross_product(v, second, third);
  endfunction

  // Eye-space direction of the quad's chosen point
  function automatic void sweep_view(output real v[3]);
    int unsigned kind;
    real         angle;
    kind = $urandom_range(9);
    if (kind < 5) begin
      // In view
      v = '{
          random_real(-sweep_grid_limit, sweep_grid_limit),
          random_real(-sweep_grid_limit, sweep_grid_limit) / 2.0,
          -1.0
      };
    end else if (kind < 7) begin
      // Just outside the view
      v = '{
          sweep_grid_limit * random_real(1.0, 1.5) * (($urandom_range(1) == 0) ? 1.0 : -1.0),
          random_real(-sweep_grid_limit, sweep_grid_limit),
          -1.0
      };
    end else if (kind < 9) begin
      // Far off axis, nearly at right angles to the view
      angle = random_real(-PI, PI);
      v = '{$cos(angle), $sin(angle), -random_real(0.0, 0.05)};
    end else begin
      // Behind the eye
      angle = random_real(-PI, PI);
      v = '{$cos(angle), $sin(angle), random_real(0.0, 2.0)};
    end
    normalize(v);
  endfunction

  task automatic sweep_quad(int layer);
    real w;
    real h;
    real point[3];
    real eye[3];
    real distance;
    real view[3];
    for (int attempt = 0; attempt < 1000; attempt++) begin
      int unsigned size_kind;
      int unsigned angle_kind;
      real slope;
      real bearing;
      real side;
      real nearest;
      real origin_distance;
      size_kind = $urandom_range(5);
      case (size_kind)
        0: begin
          w = SWEEP_SIZE_LIMIT;
          h = SWEEP_SIZE_LIMIT;
        end
        1: begin
          w = SWEEP_SIZE_LIMIT;
          h = log_uniform(-6.0, 4.0);
        end
        2: begin
          w = log_uniform(-6.0, 4.0);
          h = SWEEP_SIZE_LIMIT;
        end
        3: begin
          w = log_uniform(10.0, 20.0);
          h = log_uniform(-6.0, 20.0);
        end
        default: begin
          w = log_uniform(-6.0, 20.0);
          h = log_uniform(-6.0, 20.0);
        end
      endcase
      if (w > SWEEP_SIZE_LIMIT) w = SWEEP_SIZE_LIMIT;
      if (h > SWEEP_SIZE_LIMIT) h = SWEEP_SIZE_LIMIT;

      // A point on an edge, from its middle to a corner, at or beyond a
      // corner, or inside
      point[2] = 0.0;
      case ($urandom_range(
          3
      ))
        0: begin
          point[0] = random_real(-1.0, 1.0) * log_uniform(-24.0, 0.0) * w / 2.0;
          point[1] = (($urandom_range(1) == 0) ? 1.0 : -1.0) * h / 2.0;
        end
        1: begin
          point[0] = (($urandom_range(1) == 0) ? 1.0 : -1.0) * w / 2.0;
          point[1] = random_real(-1.0, 1.0) * log_uniform(-24.0, 0.0) * h / 2.0;
        end
        2: begin
          point[0] = (($urandom_range(1) == 0) ? 1.0 : -1.0) * w / 2.0 * random_real(0.999, 1.001);
          point[1] = (($urandom_range(1) == 0) ? 1.0 : -1.0) * h / 2.0 * random_real(0.999, 1.001);
        end
        default: begin
          point[0] = random_real(-0.5, 0.5) * w;
          point[1] = random_real(-0.5, 0.5) * h;
        end
      endcase

      // Angle from the normal: facing, grazing, or edge-on to the accuracy
      // of the transform
      angle_kind = $urandom_range(3);
      if (angle_kind == 0) slope = random_real(0.0, 1.4);
      else if (angle_kind == 3) slope = PI / 2.0;
      else slope = PI / 2.0 - log_uniform(-20.0, -2.0);
      bearing = random_real(-PI, PI);
      side = ($urandom_range(1) == 0) ? 1.0 : -1.0;

      // Distance from the point, down to the near plane
      sweep_view(view);
      case ($urandom_range(
          2
      ))
        0: distance = random_real(0.5, 4.0) * NEAR / ((view[2] < -0.1) ? -view[2] : 1.0);
        1: distance = log_uniform(-8.0, 6.0);
        default: distance = log_uniform(6.0, 21.0);
      endcase
      eye[0] = point[0] + distance * $sin(slope) * $cos(bearing);
      eye[1] = point[1] + distance * $sin(slope) * $sin(bearing);
      eye[2] = side * distance * $cos(slope);
      if (angle_kind == 3) begin
        eye[2] = side * $sqrt(eye[0] * eye[0] + eye[1] * eye[1]) / SWEEP_ACCURACY *
            random_real(1.0, 4.0);
      end

      nearest = 1.0e30;
      for (int sign = -1; sign <= 1; sign += 2) begin
        real gap;
        gap = $sqrt((eye[0] - sign * w / 2.0) ** 2 + eye[2] * eye[2]);
        if (gap < nearest) nearest = gap;
        gap = $sqrt((eye[1] - sign * h / 2.0) ** 2 + eye[2] * eye[2]);
        if (gap < nearest) nearest = gap;
      end
      origin_distance = $sqrt(eye[0] * eye[0] + eye[1] * eye[1] + eye[2] * eye[2]);
      sweep_drawn++;
      if (sweep_unbounded || (origin_distance <= SWEEP_CONDITION * nearest && magnitude(
              eye[2]
          ) >= origin_distance / SWEEP_ACCURACY && (magnitude(
              eye[2]
          ) >= 0.125 || origin_distance <= 1.0))) begin
        break;
      end
      sweep_rejected++;
    end

    // Rotation that takes the direction from the eye to the point onto the view
    begin
      real toward[3];
      real layer_second[3];
      real layer_third[3];
      real eye_second[3];
      real eye_third[3];
      real rolled_second[3];
      real rolled_third[3];
      real roll;
      for (int k = 0; k < 3; k++) toward[k] = point[k] - eye[k];
      normalize(toward);
      complete_frame(toward, layer_second, layer_third);
      complete_frame(view, eye_second, eye_third);
      roll = random_real(-PI, PI);
      for (int k = 0; k < 3; k++) begin
        rolled_second[k] = $cos(roll) * eye_second[k] + $sin(roll) * eye_third[k];
        rolled_third[k]  = -$sin(roll) * eye_second[k] + $cos(roll) * eye_third[k];
      end
      for (int column = 0; column < 3; column++) begin
        for (int k = 0; k < 3; k++) begin
          axis[layer][column][k] = round_fp(view[k] * toward[column] +
                                            rolled_second[k] * layer_second[column] +
                                            rolled_third[k] * layer_third[column]);
        end
      end
    end
    size_w[layer]   = round_fp(w);
    size_h[layer]   = round_fp(h);
    enabled[layer]  = 1'b1;
    opaque[layer]   = 1'b0;
    cylinder[layer] = 1'b0;
    set_eye(layer, eye);
    $display("sweep layer %0d: %g x %g m, point (%g, %g), eye (%g, %g, %g), view (%g, %g, %g)",
             layer, size_w[layer], size_h[layer], point[0], point[1], eye[0], eye[1], eye[2],
             view[0], view[1], view[2]);
    if (w >= SWEEP_SIZE_LIMIT || h >= SWEEP_SIZE_LIMIT) sweep_largest++;
  endtask

  // Three frames in four on the display's grid, every fourth on a grid whose
  // corners reach a tangent of 100, with the top quad opaque in every other
  // frame
  task automatic sweep_scene(int unsigned scene);
    if (scene % 4 == 3) begin
      make_edge_grid(100.0);
      sweep_grid_limit = 90.0;
    end else begin
      make_grid(0.15);
      sweep_grid_limit = 1.2;
    end
    clear_layers();
    $display("sweep frame %0d", scene);
    for (int layer = 0; layer < SWEEP_QUADS; layer++) sweep_quad(layer);
    opaque[SWEEP_QUADS-1] = scene % 2 == 1;

    // A floor 2^20 m wide whose near edge lies in the eye's plane z = 0, so
    // that the edge's plane has no x or y component
    if (scene == 0) begin
      real along_x[3];
      real ahead[3];
      real up[3];
      real origin[3];
      along_x = '{1.0, 0.0, 0.0};
      ahead   = '{0.0, 0.0, -1.0};
      up      = '{0.0, 1.0, 0.0};
      origin  = '{0.0, -0.25, -1.0};
      set_axes(0, along_x, ahead, up, origin, SWEEP_SIZE_LIMIT, 2.0);
    end
  endtask

  initial begin
    cfg = '0;
    frame_start = 1'b0;
    ready = 1'b0;
    ready_slice = '0;
    ready_bank = 1'b0;
    rows_loaded = '0;
    grid_corner = '0;
    table_entry = '0;
    release_pulse = 1'b0;
    release_bank = 1'b0;
    list_read = 1'b0;
    list_bank = 1'b0;
    list_cell = '0;
    clear_layers();
    release_early = $test$plusargs("release_early");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // The extreme and queued scenes run in a process of their own
    if (special_scenes) wait (1'b0);

    // One large facing quad covers every cell
    make_grid(0.15);
    clear_layers();
    place_layer(3, 0.0, 0.0, 0.0, 0.0, 0.0, -2.0, 8.0, 8.0, 1'b0);
    run_frame();

    // Random quads and poses, including layers through the near plane
    for (int scene = 0; scene < 6; scene++) begin
      random_scene((scene == 0) ? 16 : 3 + $urandom_range(8), 20);
      run_frame();
    end

    // Random cylinders among the quads
    for (int scene = 0; scene < 4; scene++) begin
      random_scene(4 + $urandom_range(8), 20, 50);
      run_frame();
    end

    // Horizon-crossing floor quad below four real layers: no false drop above the horizon
    clear_layers();
    place_layer(0, 0.0, -1.5707963, 0.0, 0.0, -1.6, -20.0, 20.0, 42.0, 1'b0);
    for (int layer = 1; layer < 5; layer++) begin
      place_layer(layer, 0.0, 0.0, 0.0, 0.0, 0.0, -1.0 - 0.2 * layer, 8.0, 8.0, 1'b0);
    end
    // Narrow quads rotated in their plane, beside the cells they do not touch
    place_layer(5, 0.0, 0.0, 0.785398, 0.9, 0.3, -2.0, 0.1, 3.0, 1'b0);
    place_layer(6, 0.3, 0.2, -0.6, -0.8, -0.1, -1.5, 0.05, 2.0, 1'b0);
    make_grid(0.1);
    drop_events = 0;
    tight_cells = 0;
    run_frame();
    $display("floor and rotated quads: %0d cells with at most four possible layers, %0d drops",
             tight_cells, drop_events);

    // A 200 degree cylinder seen from near its axis, behind four real layers:
    // cells it does not reach must not list it
    clear_layers();
    place_layer(0, 2.27, 0.0, 0.0, 0.1, 0.05, -0.1, 2.0, 3.49, 1'b0);
    cylinder[0] = 1'b1;
    aspect[0]   = 2.0 * 3.49 / 1.5;
    for (int layer = 1; layer < 5; layer++) begin
      place_layer(layer, 0.0, 0.0, 0.0, 0.0, 0.0, -1.0 - 0.2 * layer, 8.0, 8.0, 1'b0);
    end
    drop_events = 0;
    tight_cells = 0;
    run_frame();
    $display("wide cylinder: %0d cells with at most four possible layers, %0d drops", tight_cells,
             drop_events);

    // Sixteen cylinders: the first cell waits for the corner rays of all of them
    begin
      int unsigned quad_worst;
      quad_worst = worst_first_cell;
      worst_first_cell = 0;
      clear_layers();
      for (int layer = 0; layer < 16; layer++) begin
        place_layer(layer, 0.4 * layer, 0.0, 0.0, 0.05, 0.0, -0.05, 1.0 + 0.1 * layer, 2.0, 1'b0);
        cylinder[layer] = 1'b1;
      end
      run_frame();
      cylinder_first_cell = worst_first_cell;
      worst_first_cell = quad_worst;
    end

    // A fifth overlapping layer drops exactly the lowest
    clear_layers();
    for (int layer = 2; layer < 7; layer++) begin
      place_layer(layer, 0.0, 0.0, 0.0, 0.0, 0.0, -1.0 - 0.1 * layer, 9.0, 9.0, 1'b0);
    end
    drop_events = 0;
    run_frame();
    if (BUILD_LAYERS == LAYERS && drop_events != (width / 32) * (height / 32)) begin
      $error("five full layers gave %0d drops over %0d cells", drop_events,
             (width / 32) * (height / 32));
      errors++;
    end

    // An opaque quad in front culls everything below it, with no drops
    clear_layers();
    for (int layer = 0; layer < 9; layer++) begin
      place_layer(layer, 0.0, 0.0, 0.0, 0.0, 0.0, -3.0 + 0.1 * layer, 9.0, 9.0, 1'b0);
    end
    place_layer(9, 0.0, 0.0, 0.3, 0.0, 0.0, -1.0, 9.0, 9.0, 1'b1);
    place_layer(12, 0.0, 0.0, 0.0, 0.2, 0.1, -0.8, 0.2, 0.2, 1'b0);
    drop_events = 0;
    run_frame();
    if (drop_events != 0) begin
      $error("culled layers counted as %0d drops", drop_events);
      errors++;
    end

    // A frame start while layer records are in flight, then a normal frame
    random_scene(12, 30);
    load_cfg();
    @(negedge clk);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    repeat (100) @(negedge clk);
    ready = 1'b1;
    ready_slice = '0;
    ready_bank = 1'b0;
    @(negedge clk);
    ready = 1'b0;
    repeat (30) @(negedge clk);
    run_frame();

    // Sticky lanes across a row of cells with layers coming and going
    clear_layers();
    for (int layer = 0; layer < 6; layer++) begin
      place_layer(layer, 0.0, 0.0, 0.0, -0.8 + 0.3 * layer, 0.0, -1.0, 0.5, 3.0, 1'b0);
    end
    run_frame();

    // Cylinders seen from outside, alone and among quads
    outside_listed = 0;
    outside_empty = 0;
    outside_hit = 0;
    if (!$value$plusargs("OUTSIDE_SCENES=%d", outside_scenes)) outside_scenes = 8;
    for (int scene = 0; scene < outside_scenes; scene++) begin
      outside_scene(1 + $urandom_range(5));
      if (scene >= 4) begin
        for (int layer = 8; layer < 12; layer++) begin
          place_layer(layer, random_real(-0.5, 0.5), random_real(-0.5, 0.5), random_real(-0.5, 0.5),
                      random_real(-1.0, 1.0), random_real(-0.6, 0.6), random_real(-3.0, -0.8),
                      random_real(0.2, 1.5), random_real(0.2, 1.5), 1'b0);
        end
      end
      run_frame();
    end

    // Eye exactly on the radius, inside the arc's span and in its opening
    clear_layers();
    place_cylinder(0, 1.0, 2.0, 2.0, 0.0, 0.0, -1.0, 0.3, 0.0);
    place_cylinder(1, 1.5, 4.0, 3.0, 1.5 * $sin(3.0), 0.1, -1.5 * $cos(3.0), 0.3, 0.0);
    place_cylinder(2, 0.5, 6.0, 4.0, 0.5, 0.0, 0.0, 0.3, 0.1);
    run_frame();

    // Eye crossing the radius between slices, outwards at 0.9, 0.97, 1.04 and
    // 1.11 r, then inwards
    for (int direction = 0; direction < 2; direction++) begin
      clear_layers();
      place_cylinder(0, 1.0, 3.0, 2.0, 0.0, 0.05, -0.9, 0.2, 0.0);
      place_cylinder(1, 0.8, 5.0, 1.5, 0.9 * 0.8 * $sin(0.7), -0.1, -0.9 * 0.8 * $cos(0.7), 0.4,
                     0.1);
      for (int layer = 0; layer < 2; layer++) begin
        real radius;
        real bearing;
        moving[layer] = 1'b1;
        radius = size_w[layer];
        bearing = (layer == 0) ? 0.0 : 0.7;
        move_base[layer][0] = radius * ((direction == 0) ? 0.9 : 1.11) * $sin(bearing);
        move_base[layer][1] = (layer == 0) ? 0.05 : -0.1;
        move_base[layer][2] = -radius * ((direction == 0) ? 0.9 : 1.11) * $cos(bearing);
        move_step[layer][0] = radius * ((direction == 0) ? 0.07 : -0.07) * $sin(bearing);
        move_step[layer][1] = 0.0;
        move_step[layer][2] = -radius * ((direction == 0) ? 0.07 : -0.07) * $cos(bearing);
      end
      run_frame();
    end

    // Cylinders partly behind the eye: one turned beside it, one tilted over it
    clear_layers();
    orient_cylinder(0, 1.7, 0.0, 0.0, 1.0, 5.5, 1.0, 0.0, 0.2, -1.3);
    orient_cylinder(1, 0.0, 1.45, 0.0, 2.0, 2.5, 0.6, 0.3, -0.5, -2.2);
    orient_cylinder(2, 3.0, 0.2, 0.1, 0.6, 6.2, 0.5, 0.4, 0.0, -0.55);
    run_frame();

    // A wall of 3 radians and 0.8 m on a radius of 2 m, seen from 0.7 m off its
    // axis and above its rim. Between the corner rays the far side reaches
    // past the corners' heights. In each of the first three views the rim
    // passes 5 mm below the corner rays' hits, which lie 4 mm to 18 mm above
    // it, in one cell. The other views sweep the rim across the cells.
    make_grid(0.15);
    rim_count = 1'b1;
    for (int view = 0; view < 12; view++) begin
      real rim_yaw[3] = '{-0.125, 0.15, -0.1};
      real rim_pitch[3] = '{0.54, 0.6, 0.5};
      real rim_height[3] = '{2.372, 2.675, 2.225};
      clear_layers();
      if (view < 3) begin
        orient_cylinder(0, rim_yaw[view], rim_pitch[view], 0.0, 2.0, 3.0, 7.5, -0.7,
                        rim_height[view], 0.0);
      end else begin
        orient_cylinder(0, -0.3 + 0.35 * real'(view % 3), 0.45 + 0.15 * real'(view / 3), 0.0, 2.0,
                        3.0, 7.5, -0.7, 2.372, 0.0);
      end
      run_frame();
    end
    rim_count = 1'b0;
    $display("wall seen from above its rim: %0d cells, %0d listed, %0d hit", rim_cells, rim_listed,
             rim_hit);

    begin
      real percent;
      percent = (outside_listed == 0) ? 0.0 : 100.0 * real'(outside_empty) / real'(outside_listed);
      $display("cylinders seen from outside: %0d cell listings, %0d with no hit (%0.1f%%), %0d hit",
               outside_listed, outside_empty, percent, outside_hit);
    end

    // A cylinder around the eye is listed in every cell
    place_layer(2, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 2.0, 3.0, 1'b0);
    cylinder[2] = 1'b1;
    run_frame();

    finish_test();
  end

  task automatic finish_test();
    $display("cells %0d, hit layers %0d, apart layers %0d, drops %0d", cells_checked, must_total,
             mustnot_total, drops_total);
    $display("first cell listed %0d cycles after the transforms (worst), worst cell %0d cycles",
             worst_first_cell, worst_cell_cycles);
    $display("first cell with sixteen cylinders listed after %0d cycles", cylinder_first_cell);
    if (cylinder_first_cell > 200) begin
      $error("first cell with sixteen cylinders took %0d cycles, limit 200", cylinder_first_cell);
      errors++;
    end
    if (worst_first_cell > 200) begin
      $error("first cell took %0d cycles, limit 200", worst_first_cell);
      errors++;
    end
    if (worst_cell_cycles > 64) begin
      $error("a cell took %0d cycles, limit 64", worst_cell_cycles);
      errors++;
    end
    if (release_early) begin
      $display(
          "early releases %0d, lists written after release %0d, cells read from such banks %0d",
          early_releases, released_writes, reused_cells);
      if (early_releases == 0 || released_writes == 0 || reused_cells == 0) begin
        $error("no list written to a released bank and read after its next slice start");
        errors++;
      end
    end
    if (errors == 0) $display("PASS tb_binner lanes %0d", LANES);
    else $display("FAIL tb_binner lanes %0d: %0d errors", LANES, errors);
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("FAIL tb_binner: watchdog");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Extreme and queued scenes
  // ---------------------------------------------------------------------------
  // One frame task call for all of them, because Verilator's coverage build
  // inlines the frame task at every call and cannot split a call inside a
  // branch of the scene program. These processes come last in the module, so
  // that the regular scenes keep their random draws.
  initial begin
    int unsigned frames;
    int unsigned gap;
    bit          extremes;
    bit          sweep;
    bit          busy;
    int unsigned first_before;
    int unsigned cell_before;
    extremes = $test$plusargs("extremes");
    sweep = $test$plusargs("sweep") || $test$plusargs("sweep_unbounded");
    sweep_unbounded = $test$plusargs("sweep_unbounded");
    busy = $test$plusargs("busy");
    if (!$value$plusargs("queued_frames=%d", queued_frames)) queued_frames = 0;
    void'($value$plusargs("hold_rows=%d", hold_rows));
    special_scenes = extremes || sweep || busy || queued_frames != 0;
    if (special_scenes) begin
      frames = extremes ? EXTREME_SCENES : sweep ? SWEEP_SCENES : busy ? BUSY_SCENES : queued_frames;
      wait (rst_n);
      repeat (5) @(negedge clk);
      for (int unsigned frame = 0; frame < frames; frame++) begin
        gap = 0;
        if (extremes) extreme_scene(frame);
        else if (sweep) sweep_scene(frame);
        else if (busy) busy_scene(frame);
        else queued_scene(frame, gap);
        clear_busy();
        busy_count   = busy;
        first_before = worst_first_cell;
        cell_before  = worst_cell_cycles;
        if (busy) begin
          worst_first_cell  = 0;
          worst_cell_cycles = 0;
        end
        run_frame(gap);
        busy_count = 1'b0;
        if (busy) begin
          report_busy(
              (frame == 0) ? "sixteen cylinders" : (frame == 1) ? "sixteen random layers" :
                          "sixteen opaque quads");
          $display("  first cell %0d cycles after the transforms (worst), worst cell %0d cycles",
                   worst_first_cell, worst_cell_cycles);
          if (frame == 0) cylinder_first_cell = worst_first_cell;
          if (first_before > worst_first_cell) worst_first_cell = first_before;
          if (cell_before > worst_cell_cycles) worst_cell_cycles = cell_before;
        end
      end
      make_grid(0.15);
      if (sweep) begin
        $display("swept quads: %0d, %0d of them %0.0f m wide or high, %0d draws set aside of %0d",
                 SWEEP_SCENES * SWEEP_QUADS, sweep_largest, SWEEP_SIZE_LIMIT, sweep_rejected,
                 sweep_drawn);
      end
      if (queued_frames != 0) begin
        $display("queued slice jobs: %0d offered while the slice before was listed, %0d frames",
                 queued_offers, queued_frames);
        if (queued_offers == 0) begin
          $error("no slice job was offered while the binner listed the slice before");
          errors++;
        end
      end
      finish_test();
    end
  end

  // The next slice is offered a gap after this one, as when the binner takes
  // longer than the setup program between two slices
  always @(negedge clk) begin
    if (pending_slice >= 0 && cycle >= pending_cycle) begin
      int unsigned slice;
      slice = pending_slice - 1;
      if (int'(slice) > released_slice &&
          !(bank_valid[slice%2] && bank_slice[slice%2] == slice &&
            bank_listed[slice%2] == (CELL_W + 1)'(width / 32))) begin
        queued_offers++;
      end
      pending_slice = -1;
      offer_slice(slice + 1);
    end
  end

  // Pipeline use, counted in a process placed after the others so that the
  // regular scenes keep their random draws
  always @(posedge clk) begin
    if (busy_count && u_dut.slice_start) busy_window = 1'b1;
    if (busy_window) begin
      busy_cycles++;
      for (int pipe = 0; pipe < PIPES; pipe++) pipe_busy[pipe] += pipe_take[pipe];
      if (u_dut.list_write && u_dut.cell_q == u_dut.last_cell_q) begin
        busy_window = 1'b0;
        busy_slices++;
      end
    end
  end

  // Lists the binner finishes after the ray generator side gave up the slice
  always @(posedge clk) begin
    if (u_dut.list_write && !bank_valid[u_dut.bank_q]) released_writes++;
  end

endmodule
