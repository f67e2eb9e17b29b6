// =============================================================================
// slv_lane.sv : ray-layer intersection, level selection, texel address
// =============================================================================

module slv_lane
  import slv_pkg::*;
  import slv_fp_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic             clk,
    input logic             rst_n,
    // Only the layer table of the configuration is read
    /* verilator lint_off UNUSEDSIGNAL */
    input slv_cfg_t         cdc_eye_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input slv_level_table_t cdc_eye_levels,

    // Transform table, entry valid on the next cycle
    output logic                           lane_table_read,
    output logic                           lane_table_bank,
    output logic             [LAYER_W-1:0] lane_table_layer,
    // The binner's record in the entry is not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slv_table_entry_t               table_lane_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pixels from the ray generator
    input logic           raygen_lane_valid,
    input slv_pixel_tag_t raygen_lane_tag,
    input slv_ray_t       raygen_lane_ray,
    input slv_lane_job_t  raygen_lane_job,

    // Samples to the texel fetch, a fixed latency later
    output logic           lane_fetch_valid,
    output slv_pixel_tag_t lane_fetch_tag,
    output slv_sample_t    lane_fetch_sample
);

  // ---------------------------------------------------------------------------
  // Stage numbers, in cycles from the pixel at the ports
  // ---------------------------------------------------------------------------
  localparam int unsigned S_ENTRY = 1;
  localparam int unsigned S_PARTIAL = S_ENTRY + FP_FMA_LATENCY;
  localparam int unsigned S_DIRECTION = S_PARTIAL + FP_FMA_LATENCY;
  localparam int unsigned S_SQUARES = S_DIRECTION + FP_MUL_LATENCY;
  localparam int unsigned S_COEFFICIENTS = S_SQUARES + FP_FMA_LATENCY;
  localparam int unsigned S_DISCRIMINANT = S_COEFFICIENTS + FP_FMA_LATENCY;
  localparam int unsigned S_ROOT = S_DISCRIMINANT + FP_SQRT_LATENCY;
  localparam int unsigned S_Q = S_ROOT + FP_ADD_LATENCY;
  localparam int unsigned S_RECIP = S_Q + FP_RECIP_LATENCY;
  localparam int unsigned S_T = S_RECIP + FP_MUL_LATENCY;
  localparam int unsigned S_ORDER = S_T + 1;
  localparam int unsigned S_HIT = S_ORDER + FP_FMA_LATENCY;
  localparam int unsigned S_ANGLE = S_HIT + FP_ATAN2_LATENCY;
  localparam int unsigned S_SCALE_START = S_ANGLE - FP_MUL_LATENCY - FP_RECIP_LATENCY;
  localparam int unsigned S_U = S_ANGLE + FP_FMA_LATENCY;
  localparam int unsigned S_PERIOD = S_ANGLE + FP_MUL_LATENCY;
  localparam int unsigned S_SELECT = S_U + 1;
  localparam int unsigned S_OUT = S_SELECT + LANE_LEVEL_LATENCY;

  localparam fp32_t FP32_PI = 32'h4049_0FDB;

  if (S_OUT != LANE_LATENCY) begin : g_latency_check
    $error("slv_lane: pipeline length does not match LANE_LATENCY");
  end

  function automatic fp32_t negate(fp32_t value);
    return {~value[31], value[30:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Pixel valid, layer and side data
  // ---------------------------------------------------------------------------
  logic [    S_OUT:0] valid_q;
  logic [LAYER_W-1:0] layer_q     [S_SELECT+1];
  logic [ S_SELECT:0] cylinder_q;
  logic               cylinder_in;

  assign cylinder_in = cdc_eye_active.layer[raygen_lane_job.layer].cylinder;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[S_OUT:1] <= '0;
    end else begin
      valid_q[S_OUT:1] <= valid_q[S_OUT-1:0];
    end
  end

  assign valid_q[0] = raygen_lane_valid;
  assign layer_q[0] = raygen_lane_job.layer;
  assign cylinder_q[0] = cylinder_in;

  for (genvar stage = 1; stage <= S_SELECT; stage++) begin : g_layer
    always_ff @(posedge clk) begin
      layer_q[stage]    <= layer_q[stage-1];
      cylinder_q[stage] <= cylinder_q[stage-1];
    end
  end

  slv_pixel_tag_t tag_out;
  slv_lane_job_t  job_select;
  slv_quad_pos_e  quad_pos_select;

  slv_lane_pipe #(
      .WIDTH  ($bits(slv_pixel_tag_t)),
      .LATENCY(S_OUT)
  ) u_tag (
      .clk     (clk),
      .in_data (raygen_lane_tag),
      .out_data(tag_out)
  );

  slv_lane_pipe #(
      .WIDTH  ($bits(slv_lane_job_t) + $bits(slv_quad_pos_e)),
      .LATENCY(S_SELECT)
  ) u_job (
      .clk     (clk),
      .in_data ({raygen_lane_job, raygen_lane_tag.quad_pos}),
      .out_data({job_select, quad_pos_select})
  );

  // ---------------------------------------------------------------------------
  // Table read
  // ---------------------------------------------------------------------------
  assign lane_table_read  = raygen_lane_valid;
  assign lane_table_bank  = raygen_lane_tag.bank;
  assign lane_table_layer = raygen_lane_job.layer;

  slv_ray_t   ray_entry;
  slv_mat34_t xform;

  always_ff @(posedge clk) begin
    ray_entry <= raygen_lane_ray;
  end

  assign xform = table_lane_entry.xform;

  // ---------------------------------------------------------------------------
  // Direction D = M (x, y, -1) and origin o = M (0, 0, 0, 1)
  // ---------------------------------------------------------------------------
  fp32_t [2:0] origin_entry;
  fp32_t [2:0] partial;
  fp32_t [2:0] column1_partial;
  fp32_t       ray_y_partial;
  fp32_t [2:0] direction;

  slv_lane_pipe #(
      .WIDTH  (4 * 32),
      .LATENCY(FP_FMA_LATENCY)
  ) u_partial_operands (
      .clk     (clk),
      .in_data ({xform[0][1], xform[1][1], xform[2][1], ray_entry.y}),
      .out_data({column1_partial[0], column1_partial[1], column1_partial[2], ray_y_partial})
  );

  for (genvar row = 0; row < 3; row++) begin : g_direction
    assign origin_entry[row] = xform[row][3];

    slv_fp_fma u_first (
        .clk(clk),
        .en (1'b1),
        .a  (xform[row][0]),
        .b  (ray_entry.x),
        .c  (negate(xform[row][2])),
        .y  (partial[row])
    );

    slv_fp_fma u_second (
        .clk(clk),
        .en (1'b1),
        .a  (column1_partial[row]),
        .b  (ray_y_partial),
        .c  (partial[row]),
        .y  (direction[row])
    );
  end

  // ---------------------------------------------------------------------------
  // Cylinder constant c = ox^2 + oz^2 - 1
  // ---------------------------------------------------------------------------
  fp32_t constant_partial;
  fp32_t origin_z_partial;
  fp32_t constant_c;

  slv_fp_fma u_constant_first (
      .clk(clk),
      .en (1'b1),
      .a  (origin_entry[0]),
      .b  (origin_entry[0]),
      .c  (FP32_MINUS_ONE),
      .y  (constant_partial)
  );

  slv_lane_pipe #(
      .WIDTH  (32),
      .LATENCY(FP_FMA_LATENCY)
  ) u_origin_z_partial (
      .clk     (clk),
      .in_data (origin_entry[2]),
      .out_data(origin_z_partial)
  );

  slv_fp_fma u_constant_second (
      .clk(clk),
      .en (1'b1),
      .a  (origin_z_partial),
      .b  (origin_z_partial),
      .c  (constant_partial),
      .y  (constant_c)
  );

  // ---------------------------------------------------------------------------
  // Quadratic a = Dx^2 + Dz^2, half b = ox Dx + oz Dz, cross product ox Dz - oz Dx
  // ---------------------------------------------------------------------------
  fp32_t [2:0] origin_direction;
  fp32_t       square_x;
  fp32_t       cross_x;
  fp32_t       direction_z_squares;
  fp32_t       origin_z_squares;
  fp32_t       coefficient_a;
  fp32_t       coefficient_b;
  fp32_t       cross_z;
  fp32_t       origin_x_squares;
  fp32_t       cross_product;

  slv_lane_pipe #(
      .WIDTH  (3 * 32),
      .LATENCY(S_DIRECTION - S_ENTRY)
  ) u_origin_direction (
      .clk     (clk),
      .in_data (origin_entry),
      .out_data(origin_direction)
  );

  slv_fp_mul u_square_x (
      .clk(clk),
      .en (1'b1),
      .a  (direction[0]),
      .b  (direction[0]),
      .y  (square_x)
  );

  slv_fp_mul u_cross_x (
      .clk(clk),
      .en (1'b1),
      .a  (origin_direction[0]),
      .b  (direction[0]),
      .y  (cross_x)
  );

  slv_fp_mul u_cross_z (
      .clk(clk),
      .en (1'b1),
      .a  (origin_direction[2]),
      .b  (direction[0]),
      .y  (cross_z)
  );

  slv_lane_pipe #(
      .WIDTH  (3 * 32),
      .LATENCY(FP_MUL_LATENCY)
  ) u_squares_operands (
      .clk     (clk),
      .in_data ({direction[2], origin_direction[2], origin_direction[0]}),
      .out_data({direction_z_squares, origin_z_squares, origin_x_squares})
  );

  slv_fp_fma u_coefficient_a (
      .clk(clk),
      .en (1'b1),
      .a  (direction_z_squares),
      .b  (direction_z_squares),
      .c  (square_x),
      .y  (coefficient_a)
  );

  slv_fp_fma u_coefficient_b (
      .clk(clk),
      .en (1'b1),
      .a  (origin_z_squares),
      .b  (direction_z_squares),
      .c  (cross_x),
      .y  (coefficient_b)
  );

  slv_fp_fma u_cross (
      .clk(clk),
      .en (1'b1),
      .a  (origin_x_squares),
      .b  (direction_z_squares),
      .c  (negate(cross_z)),
      .y  (cross_product)
  );

  // ---------------------------------------------------------------------------
  // Discriminant b^2 - a c = a - (o x D)^2 and its root
  // ---------------------------------------------------------------------------
  // The cross-product form cancels far less than b^2 - a c when the eye is
  // far from the axis, where b^2 and a c agree in their leading bits.
  fp32_t discriminant;
  // The sign of the root is replaced by the sign of b
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t root;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_fp_fma u_discriminant (
      .clk(clk),
      .en (1'b1),
      .a  (negate(cross_product)),
      .b  (cross_product),
      .c  (coefficient_a),
      .y  (discriminant)
  );

  slv_fp_sqrt u_root (
      .clk(clk),
      .en (1'b1),
      .a  (discriminant),
      .y  (root)
  );

  // ---------------------------------------------------------------------------
  // q = -(b + sign(b) root), roots q / a and c / q
  // ---------------------------------------------------------------------------
  // The root gets the sign of b, so the sum never cancels.
  fp32_t coefficient_b_root;
  fp32_t q_sum;
  fp32_t q;
  fp32_t reciprocal_a;
  fp32_t reciprocal_a_q;
  fp32_t root_a;
  fp32_t root_a_t;

  slv_lane_pipe #(
      .WIDTH  (32),
      .LATENCY(S_ROOT - S_COEFFICIENTS)
  ) u_coefficient_b_root (
      .clk     (clk),
      .in_data (coefficient_b),
      .out_data(coefficient_b_root)
  );

  slv_fp_add u_q (
      .clk(clk),
      .en (1'b1),
      .a  (coefficient_b_root),
      .b  ({coefficient_b_root[31], root[30:0]}),
      .y  (q_sum)
  );

  assign q = negate(q_sum);

  slv_fp_recip u_reciprocal_a (
      .clk(clk),
      .en (1'b1),
      .a  (coefficient_a),
      .y  (reciprocal_a)
  );

  slv_lane_pipe #(
      .WIDTH  (32),
      .LATENCY(S_Q - S_COEFFICIENTS - FP_RECIP_LATENCY)
  ) u_reciprocal_a_q (
      .clk     (clk),
      .in_data (reciprocal_a),
      .out_data(reciprocal_a_q)
  );

  slv_fp_mul u_root_a (
      .clk(clk),
      .en (1'b1),
      .a  (q),
      .b  (reciprocal_a_q),
      .y  (root_a)
  );

  slv_lane_pipe #(
      .WIDTH  (32),
      .LATENCY(S_T - S_Q - FP_MUL_LATENCY)
  ) u_root_a_t (
      .clk     (clk),
      .in_data (root_a),
      .out_data(root_a_t)
  );

  // ---------------------------------------------------------------------------
  // Shared reciprocal and product: c / q, or the quad's t = -oz / Dz
  // ---------------------------------------------------------------------------
  // Origin, direction and c travel in one chain tapped at each use
  fp32_t       constant_q;
  fp32_t [2:0] origin_q;
  fp32_t [2:0] direction_q;
  fp32_t       constant_recip;
  fp32_t [2:0] origin_recip;
  fp32_t [2:0] direction_recip;
  fp32_t       divisor;
  fp32_t       reciprocal;
  fp32_t       root_b;

  slv_lane_pipe #(
      .WIDTH  (7 * 32),
      .LATENCY(S_Q - S_DIRECTION)
  ) u_ray_q (
      .clk     (clk),
      .in_data ({constant_c, origin_direction, direction}),
      .out_data({constant_q, origin_q, direction_q})
  );

  slv_lane_pipe #(
      .WIDTH  (7 * 32),
      .LATENCY(S_RECIP - S_Q)
  ) u_ray_recip (
      .clk     (clk),
      .in_data ({constant_q, origin_q, direction_q}),
      .out_data({constant_recip, origin_recip, direction_recip})
  );

  assign divisor = cylinder_q[S_Q] ? q : direction_q[2];

  slv_fp_recip u_reciprocal (
      .clk(clk),
      .en (1'b1),
      .a  (divisor),
      .y  (reciprocal)
  );

  slv_fp_mul u_root_b (
      .clk(clk),
      .en (1'b1),
      .a  (cylinder_q[S_RECIP] ? constant_recip : negate(origin_recip[2])),
      .b  (reciprocal),
      .y  (root_b)
  );

  // ---------------------------------------------------------------------------
  // Root order, t1 <= t2
  // ---------------------------------------------------------------------------
  fp32_t t1_order;
  fp32_t t2_order;
  logic  t1_valid_order;
  logic  t2_valid_order;

  always_ff @(posedge clk) begin
    if (!cylinder_q[S_T]) begin
      t1_order <= root_b;
      t2_order <= FP32_QNAN;
    end else if (fp_less(root_b, root_a_t)) begin
      t1_order <= root_b;
      t2_order <= root_a_t;
    end else begin
      t1_order <= root_a_t;
      t2_order <= root_b;
    end
  end

  assign t1_valid_order = fp_is_positive_finite(t1_order);
  assign t2_valid_order = fp_is_positive_finite(t2_order);

  // ---------------------------------------------------------------------------
  // Hit points o + t D for both roots
  // ---------------------------------------------------------------------------
  // Row 0 is u for a quad and x for a cylinder, row 1 is v, row 2 is z.
  fp32_t [2:0] origin_hit;
  fp32_t [2:0] direction_hit;
  fp32_t [1:0][2:0] point;

  slv_lane_pipe #(
      .WIDTH  (6 * 32),
      .LATENCY(S_ORDER - S_RECIP)
  ) u_ray_hit (
      .clk     (clk),
      .in_data ({origin_recip, direction_recip}),
      .out_data({origin_hit, direction_hit})
  );

  for (genvar row = 0; row < 3; row++) begin : g_hit
    slv_fp_fma u_first (
        .clk(clk),
        .en (1'b1),
        .a  (t1_order),
        .b  (direction_hit[row]),
        .c  (origin_hit[row]),
        .y  (point[0][row])
    );

    slv_fp_fma u_second (
        .clk(clk),
        .en (1'b1),
        .a  (t2_order),
        .b  (direction_hit[row]),
        .c  (origin_hit[row]),
        .y  (point[1][row])
    );
  end

  // ---------------------------------------------------------------------------
  // Angles and u on the arc
  // ---------------------------------------------------------------------------
  fp32_t                 angle_size;
  logic  [TEX_DIM_W-1:0] width_size;
  fp32_t                 angle_reciprocal;
  fp32_t                 width_scale;
  fp32_t                 half_width_angle;
  fp32_t                 scale;
  fp32_t                 half_period;
  fp32_t [          1:0] angle;
  fp32_t [          1:0] u_arc;

  assign angle_size = cdc_eye_active.layer[layer_q[S_SCALE_START]].size_b;
  assign width_size = cdc_eye_active.layer[layer_q[S_ANGLE-FP_MUL_LATENCY-1]].tex_width;

  slv_fp_recip u_angle_reciprocal (
      .clk(clk),
      .en (1'b1),
      .a  (angle_size),
      .y  (angle_reciprocal)
  );

  always_ff @(posedge clk) begin
    width_scale      <= fp_from_unsigned(16'(width_size));
    half_width_angle <= fp_from_unsigned(16'(width_size)) - 32'h0080_0000;
  end

  slv_fp_mul u_scale (
      .clk(clk),
      .en (1'b1),
      .a  (angle_reciprocal),
      .b  (width_scale),
      .y  (scale)
  );

  slv_fp_mul u_half_period (
      .clk(clk),
      .en (1'b1),
      .a  (scale),
      .b  (FP32_PI),
      .y  (half_period)
  );

  fp32_t half_width_u;

  slv_lane_pipe #(
      .WIDTH  (32),
      .LATENCY(FP_MUL_LATENCY)
  ) u_half_width (
      .clk     (clk),
      .in_data (half_width_angle),
      .out_data(half_width_u)
  );

  for (genvar surface = 0; surface < 2; surface++) begin : g_angle
    slv_fp_atan2 u_angle (
        .clk  (clk),
        .en   (1'b1),
        .y_in (point[surface][0]),
        .x_in (negate(point[surface][2])),
        .angle(angle[surface])
    );

    slv_fp_fma u_arc_u (
        .clk(clk),
        .en (1'b1),
        .a  (angle[surface]),
        .b  (scale),
        .c  (half_width_u),
        .y  (u_arc[surface])
    );
  end

  // ---------------------------------------------------------------------------
  // Point selection
  // ---------------------------------------------------------------------------
  fp32_t [          1:0] v_select;
  fp32_t                 u_quad_select;
  fp32_t                 half_period_select;
  logic  [          1:0] t_valid_select;
  logic  [TEX_DIM_W-1:0] width_size_select;
  logic  [TEX_DIM_W-1:0] height_size_select;
  fp32_t                 width_select;
  fp32_t                 height_select;

  // A quad's u shares the word of the far root's v
  fp32_t                 v_far_select;

  slv_lane_pipe #(
      .WIDTH  (2 * 32),
      .LATENCY(S_U - S_HIT)
  ) u_point_select (
      .clk     (clk),
      .in_data ({cylinder_q[S_HIT] ? point[1][1] : point[0][0], point[0][1]}),
      .out_data({v_far_select, v_select[0]})
  );

  assign v_select[1]   = v_far_select;
  assign u_quad_select = v_far_select;

  slv_lane_pipe #(
      .WIDTH  (2),
      .LATENCY(S_U - S_ORDER)
  ) u_t_valid_select (
      .clk     (clk),
      .in_data ({t2_valid_order, t1_valid_order}),
      .out_data(t_valid_select)
  );

  slv_lane_pipe #(
      .WIDTH  (32),
      .LATENCY(S_SELECT - S_PERIOD)
  ) u_half_period_select (
      .clk     (clk),
      .in_data (half_period),
      .out_data(half_period_select)
  );

  assign width_size_select  = cdc_eye_active.layer[layer_q[S_U-1]].tex_width;
  assign height_size_select = cdc_eye_active.layer[layer_q[S_U-1]].tex_height;

  always_ff @(posedge clk) begin
    width_select  <= fp_from_unsigned(16'(width_size_select));
    height_select <= fp_from_unsigned(16'(height_size_select));
  end

  slv_lane_point_t       point_select;
  slv_lane_point_t       point_level;
  logic            [1:0] inside_arc;

  assign inside_arc[0] = t_valid_select[0] && fp_in_range(
      u_arc[0], width_select
  ) && fp_in_range(
      v_select[0], height_select
  );
  assign inside_arc[1] = t_valid_select[1] && fp_in_range(
      u_arc[1], width_select
  ) && fp_in_range(
      v_select[1], height_select
  );

  always_comb begin
    point_select = '0;
    if (!cylinder_q[S_U]) begin
      point_select.exists = t_valid_select[0];
      point_select.covered = t_valid_select[0] && fp_in_range(u_quad_select, width_select) &&
          fp_in_range(v_select[0], height_select);
      point_select.u = u_quad_select;
      point_select.v = v_select[0];
    end else if (inside_arc[0] || (!inside_arc[1] && t_valid_select[0])) begin
      point_select.exists = 1'b1;
      point_select.covered = inside_arc[0];
      point_select.u = u_arc[0];
      point_select.v = v_select[0];
    end else begin
      point_select.exists = t_valid_select[1];
      point_select.covered = inside_arc[1];
      point_select.surface = 1'b1;
      point_select.u = u_arc[1];
      point_select.v = v_select[1];
    end
  end

  always_ff @(posedge clk) begin
    point_level <= point_select;
  end

  // ---------------------------------------------------------------------------
  // Level, texel position and line address
  // ---------------------------------------------------------------------------
  slv_lane_level #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_level (
      .clk              (clk),
      .rst_n            (rst_n),
      .layer_cfg        (cdc_eye_active.layer),
      .cdc_eye_levels   (cdc_eye_levels),
      .point_valid      (valid_q[S_SELECT]),
      .point_quad_pos   (quad_pos_select),
      .point_layer      (layer_q[S_SELECT]),
      .point_cylinder   (cylinder_q[S_SELECT]),
      .point_job        (job_select),
      .point            (point_level),
      .point_half_period(half_period_select),
      .level_sample     (lane_fetch_sample)
  );

  assign lane_fetch_valid = valid_q[S_OUT];
  assign lane_fetch_tag   = tag_out;

endmodule
