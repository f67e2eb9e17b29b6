// =============================================================================
// slv_binner_eye.sv : eye terms of one cylinder for its corner rays
// =============================================================================

module slv_binner_eye
  import slv_pkg::*;
  import slv_binner_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // One cylinder per cycle, in step with the corner rays of its arcs
    input slv_mat34_t in_bound,
    input fp32_t      in_radius,

    // Eye in the xz plane of the layer, ARC_EYE_LATENCY cycles after the inputs
    output fp32_t eye_x,
    output fp32_t eye_z,

    // c = |e_xz|^2 - r^2 of the quadratic, ARC_OFFSET_LATENCY cycles after
    output fp32_t quad_c,

    // Eye and r^2 for the hit and the plane terms, ARC_T2_LATENCY cycles after
    output fp32_t [2:0] eye_hit,
    output fp32_t       radius_squared_hit,

    // Eye inside the radius by the margin, ARC_LATENCY cycles after
    output logic eye_inside
);

  localparam int unsigned T_EYE = ARC_EYE_LATENCY;
  localparam int unsigned T_OFFSET = ARC_OFFSET_LATENCY;
  localparam int unsigned T_T2 = ARC_T2_LATENCY;
  localparam int unsigned T_ANGLE = ARC_ANGLE_LATENCY;

  localparam int unsigned INSIDE_EXP_SHIFT = 10;

  // ---------------------------------------------------------------------------
  // Eye position e = -R^T O
  // ---------------------------------------------------------------------------
  // Element [0] is x, [1] is y and [2] is z in layer space
  fp32_t [2:0] eye;
  fp32_t [2:0] dot_first;
  fp32_t [2:0] dot_second;
  fp32_t [2:0] dot_sum;
  fp32_t [2:0] bound_middle_late;
  fp32_t [2:0] bound_bottom_late;
  fp32_t       origin_middle_late;
  fp32_t       origin_bottom_late;

  slv_delay #(
      .WIDTH    (128),
      .LATENCY  (FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_middle_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_data({in_bound[1][0], in_bound[1][1], in_bound[1][2], in_bound[1][3]}),
      .out_valid(),
      .out_data({
        bound_middle_late[0], bound_middle_late[1], bound_middle_late[2], origin_middle_late
      })
  );

  slv_delay #(
      .WIDTH    (128),
      .LATENCY  (FP_MUL_LATENCY + FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_bottom_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_data({in_bound[2][0], in_bound[2][1], in_bound[2][2], in_bound[2][3]}),
      .out_valid(),
      .out_data({
        bound_bottom_late[0], bound_bottom_late[1], bound_bottom_late[2], origin_bottom_late
      })
  );

  for (genvar axis = 0; axis < 3; axis++) begin : g_axis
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
        .b  (origin_middle_late),
        .c  (dot_first[axis]),
        .y  (dot_second[axis])
    );

    slv_fp_fma u_dot_sum (
        .clk(clk),
        .en (1'b1),
        .a  (bound_bottom_late[axis]),
        .b  (origin_bottom_late),
        .c  (dot_second[axis]),
        .y  (dot_sum[axis])
    );

    assign eye[axis] = negate(dot_sum[axis]);
  end

  assign eye_x = eye[0];
  assign eye_z = eye[2];

  // ---------------------------------------------------------------------------
  // Offset term of the quadratic
  // ---------------------------------------------------------------------------
  fp32_t radius_squared;
  fp32_t radius_squared_late;
  fp32_t offset_partial;
  fp32_t eye_x_late;

  slv_fp_mul u_radius_squared (
      .clk(clk),
      .en (1'b1),
      .a  (in_radius),
      .b  (in_radius),
      .y  (radius_squared)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (T_EYE - FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_radius_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (radius_squared),
      .out_valid(),
      .out_data (radius_squared_late)
  );

  slv_fp_fma u_offset_partial (
      .clk(clk),
      .en (1'b1),
      .a  (eye[2]),
      .b  (eye[2]),
      .c  (negate(radius_squared_late)),
      .y  (offset_partial)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_eye_x_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (eye[0]),
      .out_valid(),
      .out_data (eye_x_late)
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
  // Eye and r^2 held for the far hit
  // ---------------------------------------------------------------------------
  slv_delay #(
      .WIDTH    (128),
      .LATENCY  (T_T2 - T_EYE),
      .GATE_DATA(1'b0)
  ) u_hit_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({eye, radius_squared_late}),
      .out_valid(),
      .out_data ({eye_hit, radius_squared_hit})
  );

  // ---------------------------------------------------------------------------
  // Eye inside the radius
  // ---------------------------------------------------------------------------
  // The eye is inside where c is below -2^-10 r^2; both magnitudes are
  // compared as positive FP32 values
  logic [30:0] radius_squared_offset;
  logic [30:0] inside_margin;
  logic        inside_offset;
  logic        inside_late;

  slv_delay #(
      .WIDTH    (31),
      .LATENCY  (T_OFFSET - T_EYE),
      .GATE_DATA(1'b0)
  ) u_radius_offset_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (radius_squared_late[30:0]),
      .out_valid(),
      .out_data (radius_squared_offset)
  );

  assign inside_margin = (radius_squared_offset[30:23] <= 8'(INSIDE_EXP_SHIFT)) ? '0 :
      {radius_squared_offset[30:23] - 8'(INSIDE_EXP_SHIFT), radius_squared_offset[22:0]};
  assign inside_offset = quad_c[31] && (quad_c[30:23] != '0) && (quad_c[30:0] > inside_margin);

  slv_delay #(
      .WIDTH    (1),
      .LATENCY  (T_ANGLE - T_OFFSET),
      .GATE_DATA(1'b0)
  ) u_inside_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (inside_offset),
      .out_valid(),
      .out_data (inside_late)
  );

  always_ff @(posedge clk) begin
    eye_inside <= inside_late;
  end

endmodule
