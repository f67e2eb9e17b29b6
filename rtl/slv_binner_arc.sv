// =============================================================================
// slv_binner_arc.sv : where a corner ray meets a cylinder seen from inside
// =============================================================================

module slv_binner_arc
  import slv_pkg::*;
  import slv_binner_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic clk,
    input logic rst_n,

    // One corner ray and one cylinder per cycle. The origin column of the
    // bound record is read by the eye terms alone.
    input logic                   in_valid,
    input slv_ray_t               in_tangent,
    /* verilator lint_off UNUSEDSIGNAL */
    input slv_mat34_t             in_bound,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [TAG_W-1:0] in_tag,

    // The cylinder's eye terms, shared by the arcs of both rows, at the
    // times of slv_binner_eye's outputs
    input fp32_t       eye_x,
    input fp32_t       eye_z,
    input fp32_t       quad_c,
    input fp32_t [2:0] eye_hit,
    input fp32_t       radius_squared_hit,

    // Angle about the arc centre and height of the far hit
    output logic              out_valid,
    output logic  [TAG_W-1:0] out_tag,
    output fp32_t             out_angle,
    output fp32_t             out_height,

    // Tangent plane terms, ahead of the angle
    output logic                     terms_valid,
    output logic         [TAG_W-1:0] terms_tag,
    output plane_terms_t             terms
);

  // ---------------------------------------------------------------------------
  // Stage times, in cycles from the inputs
  // ---------------------------------------------------------------------------
  localparam int unsigned T_EYE = ARC_EYE_LATENCY;
  localparam int unsigned T_SQUARES = ARC_SQUARES_LATENCY;
  localparam int unsigned T_OFFSET = ARC_OFFSET_LATENCY;
  localparam int unsigned T_B_SQUARED = ARC_B_SQUARED_LATENCY;
  localparam int unsigned T_DISC_START = ARC_DISC_LATENCY;
  localparam int unsigned T_ROOT = ARC_ROOT_LATENCY;
  localparam int unsigned T_T2 = ARC_T2_LATENCY;
  localparam int unsigned T_HIT = ARC_HIT_LATENCY;
  localparam int unsigned T_TERMS = ARC_TERMS_LATENCY;
  localparam int unsigned LATENCY = ARC_LATENCY;

  // ---------------------------------------------------------------------------
  // Ray direction in layer space
  // ---------------------------------------------------------------------------
  // D = R^T (tx, ty, -1), with R the bound record's axes; element [0] is x,
  // [1] is y and [2] is z in layer space
  fp32_t [2:0] direction_partial;
  fp32_t [2:0] direction;
  fp32_t [2:0] direction_early;
  fp32_t [2:0] bound_top_late;
  fp32_t       tangent_x_late;

  slv_delay #(
      .WIDTH    (128),
      .LATENCY  (FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_direction_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({in_bound[0][0], in_bound[0][1], in_bound[0][2], in_tangent.x}),
      .out_valid(),
      .out_data ({bound_top_late[0], bound_top_late[1], bound_top_late[2], tangent_x_late})
  );

  for (genvar axis = 0; axis < 3; axis++) begin : g_axis
    slv_fp_fma u_direction_partial (
        .clk(clk),
        .en (1'b1),
        .a  (in_bound[1][axis]),
        .b  (in_tangent.y),
        .c  (negate(in_bound[2][axis])),
        .y  (direction_partial[axis])
    );

    slv_fp_fma u_direction (
        .clk(clk),
        .en (1'b1),
        .a  (bound_top_late[axis]),
        .b  (tangent_x_late),
        .c  (direction_partial[axis]),
        .y  (direction_early[axis])
    );
  end

  slv_delay #(
      .WIDTH    (96),
      .LATENCY  (T_EYE - 2 * FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_direction_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (direction_early),
      .out_valid(),
      .out_data (direction)
  );

  // ---------------------------------------------------------------------------
  // Quadratic in the xz plane: a t^2 + 2 b t + c = 0
  // ---------------------------------------------------------------------------
  // The offset term c depends on the eye alone and comes in with it
  fp32_t       square_z;
  fp32_t       product_z;
  fp32_t [1:0] direction_xz_late;
  fp32_t       quad_a;
  fp32_t       quad_b;

  slv_fp_mul u_square_z (
      .clk(clk),
      .en (1'b1),
      .a  (direction[2]),
      .b  (direction[2]),
      .y  (square_z)
  );

  slv_fp_mul u_product_z (
      .clk(clk),
      .en (1'b1),
      .a  (eye_z),
      .b  (direction[2]),
      .y  (product_z)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_xz_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({direction[0], eye_x}),
      .out_valid(),
      .out_data (direction_xz_late)
  );

  slv_fp_fma u_quad_a (
      .clk(clk),
      .en (1'b1),
      .a  (direction_xz_late[1]),
      .b  (direction_xz_late[1]),
      .c  (square_z),
      .y  (quad_a)
  );

  slv_fp_fma u_quad_b (
      .clk(clk),
      .en (1'b1),
      .a  (direction_xz_late[0]),
      .b  (direction_xz_late[1]),
      .c  (product_z),
      .y  (quad_b)
  );

  // ---------------------------------------------------------------------------
  // Far root t2, computed without cancellation
  // ---------------------------------------------------------------------------
  fp32_t       b_squared;
  fp32_t       quad_a_late;
  fp32_t       quad_c_late;
  fp32_t       b_squared_late;
  fp32_t       discriminant;
  fp32_t       root;
  fp32_t       quad_b_root;
  fp32_t       q_magnitude;
  fp32_t [1:0] quotient_operands;
  fp32_t       numerator_late;
  fp32_t       inverse;
  fp32_t       far_root;

  slv_fp_mul u_b_squared (
      .clk(clk),
      .en (1'b1),
      .a  (quad_b),
      .b  (quad_b),
      .y  (b_squared)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (T_DISC_START - T_SQUARES),
      .GATE_DATA(1'b0)
  ) u_a_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (quad_a),
      .out_valid(),
      .out_data (quad_a_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (T_DISC_START - T_OFFSET),
      .GATE_DATA(1'b0)
  ) u_c_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (quad_c),
      .out_valid(),
      .out_data (quad_c_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (T_DISC_START - T_B_SQUARED),
      .GATE_DATA(1'b0)
  ) u_b_squared_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (b_squared),
      .out_valid(),
      .out_data (b_squared_late)
  );

  slv_fp_fma u_discriminant (
      .clk(clk),
      .en (1'b1),
      .a  (negate(quad_a_late)),
      .b  (quad_c_late),
      .c  (b_squared_late),
      .y  (discriminant)
  );

  slv_fp_sqrt u_root (
      .clk(clk),
      .en (1'b1),
      .a  (discriminant),
      .y  (root)
  );

  // a, b and c wait for the root
  fp32_t [2:0] quadratic_late;

  slv_delay #(
      .WIDTH    (96),
      .LATENCY  (T_ROOT - T_DISC_START),
      .GATE_DATA(1'b0)
  ) u_quadratic_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({quad_a_late, quad_b_root, quad_c_late}),
      .out_valid(),
      .out_data (quadratic_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (T_DISC_START - T_SQUARES),
      .GATE_DATA(1'b0)
  ) u_b_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (quad_b),
      .out_valid(),
      .out_data (quad_b_root)
  );

  slv_fp_add u_q (
      .clk(clk),
      .en (1'b1),
      .a  (root),
      .b  ({1'b0, quadratic_late[1][30:0]}),
      .y  (q_magnitude)
  );

  // b <= 0 gives t2 = (|b| + root) / a, b > 0 gives t2 = -c / (|b| + root)
  fp32_t [2:0] quadratic_q;
  logic        b_positive;

  slv_delay #(
      .WIDTH    (96),
      .LATENCY  (FP_ADD_LATENCY),
      .GATE_DATA(1'b0)
  ) u_quadratic_q_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (quadratic_late),
      .out_valid(),
      .out_data (quadratic_q)
  );

  assign b_positive = !quadratic_q[1][31] && (quadratic_q[1][30:23] != '0);
  assign quotient_operands[1] = b_positive ? q_magnitude : quadratic_q[2];
  assign quotient_operands[0] = b_positive ? negate(quadratic_q[0]) : q_magnitude;

  slv_fp_recip u_inverse (
      .clk(clk),
      .en (1'b1),
      .a  (quotient_operands[1]),
      .y  (inverse)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (FP_RECIP_LATENCY),
      .GATE_DATA(1'b0)
  ) u_numerator_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (quotient_operands[0]),
      .out_valid(),
      .out_data (numerator_late)
  );

  slv_fp_mul u_far_root (
      .clk(clk),
      .en (1'b1),
      .a  (numerator_late),
      .b  (inverse),
      .y  (far_root)
  );

  // ---------------------------------------------------------------------------
  // Hit point, angle about the arc centre and height
  // ---------------------------------------------------------------------------
  fp32_t [2:0] direction_hit;
  fp32_t [2:0] hit;
  fp32_t       angle;
  fp32_t       height;

  slv_delay #(
      .WIDTH    (96),
      .LATENCY  (T_T2 - T_EYE),
      .GATE_DATA(1'b0)
  ) u_hit_operands (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (direction),
      .out_valid(),
      .out_data (direction_hit)
  );

  for (genvar axis = 0; axis < 3; axis++) begin : g_hit
    slv_fp_fma u_hit (
        .clk(clk),
        .en (1'b1),
        .a  (far_root),
        .b  (direction_hit[axis]),
        .c  (eye_hit[axis]),
        .y  (hit[axis])
    );
  end

  slv_fp_atan2 u_angle (
      .clk  (clk),
      .en   (1'b1),
      .y_in (hit[0]),
      .x_in (negate(hit[2])),
      .angle(angle)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (FP_ATAN2_LATENCY),
      .GATE_DATA(1'b0)
  ) u_height_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (hit[1]),
      .out_valid(),
      .out_data (height)
  );

  // ---------------------------------------------------------------------------
  // Tangent plane terms: r^2 d_y and e_y d - d_y e in the xz plane
  // ---------------------------------------------------------------------------
  fp32_t       rise;
  fp32_t       rise_late;
  fp32_t [1:0] moment_product;
  fp32_t [1:0] moment;
  fp32_t [2:0] moment_operands;
  fp32_t [1:0] direction_terms;
  fp32_t [1:0] hit_terms;

  slv_fp_mul u_rise (
      .clk(clk),
      .en (1'b1),
      .a  (radius_squared_hit),
      .b  (direction_hit[1]),
      .y  (rise)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (T_TERMS - T_T2 - FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_rise_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (rise),
      .out_valid(),
      .out_data (rise_late)
  );

  slv_delay #(
      .WIDTH    (96),
      .LATENCY  (FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_moment_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({eye_hit[1], direction_hit[0], direction_hit[2]}),
      .out_valid(),
      .out_data (moment_operands)
  );

  for (genvar index = 0; index < 2; index++) begin : g_moment
    slv_fp_mul u_moment_product (
        .clk(clk),
        .en (1'b1),
        .a  (direction_hit[1]),
        .b  (eye_hit[2*index]),
        .y  (moment_product[index])
    );

    slv_fp_fma u_moment (
        .clk(clk),
        .en (1'b1),
        .a  (moment_operands[2]),
        .b  (moment_operands[1-index]),
        .c  (negate(moment_product[index])),
        .y  (moment[index])
    );
  end

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (T_TERMS - T_T2),
      .GATE_DATA(1'b0)
  ) u_direction_terms_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({direction_hit[0], direction_hit[2]}),
      .out_valid(),
      .out_data (direction_terms)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (T_TERMS - T_HIT),
      .GATE_DATA(1'b0)
  ) u_hit_terms_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({hit[0], hit[2]}),
      .out_valid(),
      .out_data (hit_terms)
  );

  always_comb begin
    terms             = '0;
    terms.hit_x       = hit_terms[1];
    terms.hit_z       = hit_terms[0];
    terms.direction_x = direction_terms[1];
    terms.direction_z = direction_terms[0];
    terms.rise        = rise_late;
    terms.moment_x    = moment[0];
    terms.moment_z    = moment[1];
  end

  // ---------------------------------------------------------------------------
  // Results and tag
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid   = valid_q[LATENCY-1];

  assign terms_valid = valid_q[T_TERMS-1];

  slv_delay #(
      .WIDTH    (TAG_W),
      .LATENCY  (T_TERMS),
      .GATE_DATA(1'b0)
  ) u_terms_tag_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (in_tag),
      .out_valid(),
      .out_data (terms_tag)
  );

  slv_delay #(
      .WIDTH    (TAG_W),
      .LATENCY  (LATENCY - T_TERMS),
      .GATE_DATA(1'b0)
  ) u_tag_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (terms_tag),
      .out_valid(),
      .out_data (out_tag)
  );

  always_ff @(posedge clk) begin
    out_angle  <= angle;
    out_height <= height;
  end

endmodule
