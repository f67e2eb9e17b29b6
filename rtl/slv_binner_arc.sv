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

    // One corner ray and one cylinder per cycle
    input logic                   in_valid,
    input slv_ray_t               in_tangent,
    input slv_mat34_t             in_bound,
    input fp32_t                  in_radius,
    input logic       [TAG_W-1:0] in_tag,

    // Angle about the arc centre and height of the far hit, and whether the
    // eye is inside the radius by the margin
    output logic              out_valid,
    output logic  [TAG_W-1:0] out_tag,
    output fp32_t             out_angle,
    output fp32_t             out_height,
    output logic              out_eye_inside
);

  // ---------------------------------------------------------------------------
  // Stage times, in cycles from the inputs
  // ---------------------------------------------------------------------------
  localparam int unsigned T_EYE = FP_MUL_LATENCY + 2 * FP_FMA_LATENCY;
  localparam int unsigned T_SQUARES = T_EYE + FP_MUL_LATENCY + FP_FMA_LATENCY;
  localparam int unsigned T_OFFSET = T_EYE + 2 * FP_FMA_LATENCY;
  localparam int unsigned T_B_SQUARED = T_SQUARES + FP_MUL_LATENCY;
  localparam int unsigned T_DISC_START = (T_OFFSET > T_B_SQUARED) ? T_OFFSET : T_B_SQUARED;
  localparam int unsigned T_ROOT = T_DISC_START + FP_FMA_LATENCY + FP_SQRT_LATENCY;
  localparam int unsigned T_Q = T_ROOT + FP_ADD_LATENCY;
  localparam int unsigned T_T2 = T_Q + FP_RECIP_LATENCY + FP_MUL_LATENCY;
  localparam int unsigned T_HIT = T_T2 + FP_FMA_LATENCY;
  localparam int unsigned T_ANGLE = T_HIT + FP_ATAN2_LATENCY;
  localparam int unsigned LATENCY = T_ANGLE + 1;

  localparam int unsigned INSIDE_EXP_SHIFT = 10;

  function automatic fp32_t negate(fp32_t value);
    return {!value[31], value[30:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Ray direction and eye position in layer space
  // ---------------------------------------------------------------------------
  // D = R^T (tx, ty, -1) and e = -R^T O, with R the bound record's axes;
  // element [0] is x, [1] is y and [2] is z in layer space
  fp32_t [2:0] direction_partial;
  fp32_t [2:0] direction;
  fp32_t [2:0] direction_early;
  fp32_t [2:0] dot_first;
  fp32_t [2:0] dot_second;
  fp32_t [2:0] dot_sum;
  fp32_t [2:0] eye;
  fp32_t [2:0] bound_top_late;
  fp32_t       tangent_x_late;
  fp32_t [2:0] bound_middle_late;
  fp32_t [2:0] bound_bottom_late;
  fp32_t [2:0] origin_middle_late;
  fp32_t [2:0] origin_bottom_late;

  slv_binner_align #(
      .WIDTH  (128),
      .LATENCY(FP_FMA_LATENCY)
  ) u_direction_delay (
      .clk     (clk),
      .in_data ({in_bound[0][0], in_bound[0][1], in_bound[0][2], in_tangent.x}),
      .out_data({bound_top_late[0], bound_top_late[1], bound_top_late[2], tangent_x_late})
  );

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(FP_MUL_LATENCY)
  ) u_dot_middle_delay (
      .clk     (clk),
      .in_data ({in_bound[1][0], in_bound[1][1], in_bound[1][2]}),
      .out_data({bound_middle_late[0], bound_middle_late[1], bound_middle_late[2]})
  );

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(FP_MUL_LATENCY + FP_FMA_LATENCY)
  ) u_dot_bottom_delay (
      .clk     (clk),
      .in_data ({in_bound[2][0], in_bound[2][1], in_bound[2][2]}),
      .out_data({bound_bottom_late[0], bound_bottom_late[1], bound_bottom_late[2]})
  );

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(FP_MUL_LATENCY)
  ) u_origin_middle_delay (
      .clk     (clk),
      .in_data ({in_bound[1][3], in_bound[1][3], in_bound[1][3]}),
      .out_data({origin_middle_late[0], origin_middle_late[1], origin_middle_late[2]})
  );

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(FP_MUL_LATENCY + FP_FMA_LATENCY)
  ) u_origin_bottom_delay (
      .clk     (clk),
      .in_data ({in_bound[2][3], in_bound[2][3], in_bound[2][3]}),
      .out_data({origin_bottom_late[0], origin_bottom_late[1], origin_bottom_late[2]})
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

    slv_fp_mul u_dot_first (
        .clk(clk),
        .en (1'b1),
        .a  (in_bound[0][axis]),
        .b  (in_bound[0][3]),
        .y  (dot_first[axis])
    );

    slv_fp_fma u_dot_second (
        .clk(clk),
        .en (1'b1),
        .a  (bound_middle_late[axis]),
        .b  (origin_middle_late[axis]),
        .c  (dot_first[axis]),
        .y  (dot_second[axis])
    );

    slv_fp_fma u_dot_sum (
        .clk(clk),
        .en (1'b1),
        .a  (bound_bottom_late[axis]),
        .b  (origin_bottom_late[axis]),
        .c  (dot_second[axis]),
        .y  (dot_sum[axis])
    );

    assign eye[axis] = negate(dot_sum[axis]);
  end

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(T_EYE - 2 * FP_FMA_LATENCY)
  ) u_direction_align (
      .clk     (clk),
      .in_data (direction_early),
      .out_data(direction)
  );

  // ---------------------------------------------------------------------------
  // Quadratic in the xz plane: a t^2 + 2 b t + c = 0
  // ---------------------------------------------------------------------------
  fp32_t radius_squared;
  fp32_t radius_squared_late;
  fp32_t square_z;
  fp32_t product_z;
  fp32_t [1:0] direction_xz_late;
  fp32_t eye_x_late;
  fp32_t quad_a;
  fp32_t quad_b;
  fp32_t offset_partial;
  fp32_t quad_c;

  slv_fp_mul u_radius_squared (
      .clk(clk),
      .en (1'b1),
      .a  (in_radius),
      .b  (in_radius),
      .y  (radius_squared)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(T_EYE - FP_MUL_LATENCY)
  ) u_radius_delay (
      .clk     (clk),
      .in_data (radius_squared),
      .out_data(radius_squared_late)
  );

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
      .a  (eye[2]),
      .b  (direction[2]),
      .y  (product_z)
  );

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(FP_MUL_LATENCY)
  ) u_xz_delay (
      .clk     (clk),
      .in_data ({direction[0], eye[0]}),
      .out_data(direction_xz_late)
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

  slv_fp_fma u_offset_partial (
      .clk(clk),
      .en (1'b1),
      .a  (eye[2]),
      .b  (eye[2]),
      .c  (negate(radius_squared_late)),
      .y  (offset_partial)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(FP_FMA_LATENCY)
  ) u_eye_x_delay (
      .clk     (clk),
      .in_data (eye[0]),
      .out_data(eye_x_late)
  );

  slv_fp_fma u_quad_c (
      .clk(clk),
      .en (1'b1),
      .a  (eye_x_late),
      .b  (eye_x_late),
      .c  (offset_partial),
      .y  (quad_c)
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

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(T_DISC_START - T_SQUARES)
  ) u_a_align (
      .clk     (clk),
      .in_data (quad_a),
      .out_data(quad_a_late)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(T_DISC_START - T_OFFSET)
  ) u_c_align (
      .clk     (clk),
      .in_data (quad_c),
      .out_data(quad_c_late)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(T_DISC_START - T_B_SQUARED)
  ) u_b_squared_align (
      .clk     (clk),
      .in_data (b_squared),
      .out_data(b_squared_late)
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

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(T_ROOT - T_DISC_START)
  ) u_quadratic_delay (
      .clk     (clk),
      .in_data ({quad_a_late, quad_b_root, quad_c_late}),
      .out_data(quadratic_late)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(T_DISC_START - T_SQUARES)
  ) u_b_align (
      .clk     (clk),
      .in_data (quad_b),
      .out_data(quad_b_root)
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

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(FP_ADD_LATENCY)
  ) u_quadratic_q_delay (
      .clk     (clk),
      .in_data (quadratic_late),
      .out_data(quadratic_q)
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

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(FP_RECIP_LATENCY)
  ) u_numerator_delay (
      .clk     (clk),
      .in_data (quotient_operands[0]),
      .out_data(numerator_late)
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
  fp32_t [2:0] eye_hit;
  fp32_t [2:0] hit;
  fp32_t       angle;
  fp32_t       height;

  slv_binner_align #(
      .WIDTH  (192),
      .LATENCY(T_T2 - T_EYE)
  ) u_hit_operands (
      .clk     (clk),
      .in_data ({direction, eye}),
      .out_data({direction_hit, eye_hit})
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

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(FP_ATAN2_LATENCY)
  ) u_height_delay (
      .clk     (clk),
      .in_data (hit[1]),
      .out_data(height)
  );

  logic        eye_inside_late;

  // The eye is inside where c = |e_xz|^2 - r^2 is below -2^-10 r^2; both
  // magnitudes are compared as positive FP32 values
  logic [30:0] radius_squared_offset;
  logic [30:0] inside_margin;
  logic        eye_inside;

  slv_binner_align #(
      .WIDTH  (31),
      .LATENCY(T_OFFSET - T_EYE)
  ) u_radius_offset_delay (
      .clk     (clk),
      .in_data (radius_squared_late[30:0]),
      .out_data(radius_squared_offset)
  );

  assign inside_margin = (radius_squared_offset[30:23] <= 8'(INSIDE_EXP_SHIFT)) ? '0 :
      {radius_squared_offset[30:23] - 8'(INSIDE_EXP_SHIFT), radius_squared_offset[22:0]};
  assign eye_inside = quad_c[31] && (quad_c[30:23] != '0) && (quad_c[30:0] > inside_margin);

  slv_binner_align #(
      .WIDTH  (1),
      .LATENCY(T_ANGLE - T_OFFSET)
  ) u_inside_delay (
      .clk     (clk),
      .in_data (eye_inside),
      .out_data(eye_inside_late)
  );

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

  assign out_valid = valid_q[LATENCY-1];

  slv_binner_align #(
      .WIDTH  (TAG_W),
      .LATENCY(LATENCY)
  ) u_tag_delay (
      .clk     (clk),
      .in_data (in_tag),
      .out_data(out_tag)
  );

  always_ff @(posedge clk) begin
    out_angle      <= angle;
    out_height     <= height;
    out_eye_inside <= eye_inside_late;
  end

endmodule
