// =============================================================================
// slv_binner_prep.sv : per-layer edges and bounds in the tangent plane
// =============================================================================

module slv_binner_prep
  import slv_pkg::*;
  import slv_binner_pkg::*;
#(
    parameter int unsigned SLOT_W = LAYER_W
) (
    input logic clk,
    input logic rst_n,

    // One corner phase of one layer per cycle, phases in order
    input logic                    in_valid,
    input logic      [PHASE_W-1:0] in_phase,
    input slv_vec3_t               in_origin,
    input slv_vec3_t               in_axis_x,
    input slv_vec3_t               in_axis_y,
    input slv_vec3_t               in_axis_z,
    input extent_t                 in_extent,
    input fp32_t                   in_near_z,
    input logic      [ SLOT_W-1:0] in_slot,
    input logic      [LAYER_W-1:0] in_layer,
    input logic                    in_opaque,
    input logic                    in_cylinder,

    // Finished layer records
    output logic                       record_valid,
    output logic          [SLOT_W-1:0] record_slot,
    output layer_record_t              record
);

  localparam int unsigned CORNER_LATENCY = PREP_CORNER_LATENCY;
  localparam int unsigned ALIGN_LATENCY = PREP_ALIGN_LATENCY;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [SLOT_W-1:0]  slot;
    logic [LAYER_W-1:0] layer;
    logic               opaque;
    logic               cylinder;
  } meta_t;

  // Multiply by 2^10, exact unless it overflows
  function automatic fp32_t scale_up(fp32_t value);
    if (value[30:23] == '0) return FP32_ZERO;
    if (value[30:23] >= 8'(255 - NEAR_EXP_SHIFT)) return {value[31], 8'hFF, 23'b0};
    return {value[31], value[30:23] + 8'(NEAR_EXP_SHIFT), value[22:0]};
  endfunction

  // z <= -2^-10
  function automatic logic in_front(fp32_t z);
    return z[31] && (z[30:0] >= NEAR_DISTANCE[30:0]);
  endfunction

  // Rescale by the power of two of max(|a|, |b|), exponent arithmetic only
  function automatic fp32_t rescale(fp32_t value, logic [7:0] top, logic flip);
    logic signed [9:0] exponent;
    fp32_t             result;
    exponent = 10'(value[30:23]) - 10'(top) + 10'sd127;
    if (value[30:23] == '0 || exponent <= 0) begin
      result = FP32_ZERO;
    end else if (exponent >= 10'sd255) begin
      result = {value[31], 8'hFF, 23'b0};
    end else begin
      result = {value[31], exponent[7:0], value[22:0]};
    end
    return flip ? negate(result) : result;
  endfunction

  // ---------------------------------------------------------------------------
  // Corner steps of the phase
  // ---------------------------------------------------------------------------
  // Quad corner k runs top left, top right, bottom right, bottom left, and
  // phase k takes corners k and k + 1. Cylinder box vertex k runs (-x, near),
  // (x, near), (x, far), (-x, far) in the layer's xz plane, and phase k takes
  // vertex k at the bottom and at the top.
  logic [3:0] sign_x;
  logic [3:0] sign_y;

  assign sign_x = 4'b1001;
  assign sign_y = 4'b1100;

  logic  [1:0][1:0] corner_index;
  logic  [1:0]      ring_index;
  fp32_t [1:0]      step_y;
  fp32_t [1:0]      step_x;
  fp32_t            step_z;

  assign corner_index[0] = in_phase;
  assign corner_index[1] = in_phase + 2'd1;
  assign ring_index      = in_phase;

  for (genvar corner = 0; corner < 2; corner++) begin : g_steps
    always_comb begin
      if (in_cylinder) begin
        step_y[corner] = (corner == 0) ? negate(in_extent.half_y) : in_extent.half_y;
        step_x[corner] = sign_x[ring_index] ? negate(in_extent.half_x) : in_extent.half_x;
      end else begin
        step_y[corner] = sign_y[corner_index[corner]] ? negate(in_extent.half_y) : in_extent.half_y;
        step_x[corner] = sign_x[corner_index[corner]] ? negate(in_extent.half_x) : in_extent.half_x;
      end
    end
  end

  assign step_z = ring_index[1] ? in_extent.far_z : in_near_z;

  // ---------------------------------------------------------------------------
  // Corners: O + z Z, then the step shared by both corners, then the other
  // ---------------------------------------------------------------------------
  // The shared step comes first, so that the middle sum is the edge's
  // midpoint M, rounded once. The edge plane and the near-plane crossing are
  // formed from M and the edge's axis, because the corners of an edge
  // 2^20 m long lose the edge's offset from the eye to rounding.
  // Vector views, element [2] is x, [1] is y and [0] is z
  fp32_t [2:0]      origin;
  fp32_t [2:0]      axis_x;
  fp32_t [2:0]      axis_y;
  fp32_t [2:0]      axis_z;
  logic             x_first;
  fp32_t [2:0]      axis_first;
  fp32_t [1:0]      step_first;
  fp32_t [2:0]      axis_second;
  fp32_t [1:0]      step_second;
  fp32_t [2:0]      base;
  fp32_t [1:0][2:0] partial;
  fp32_t [1:0][2:0] corner_point;
  fp32_t [2:0]      axis_first_late;
  fp32_t [1:0]      step_first_late;
  fp32_t [2:0]      axis_second_late;
  fp32_t [1:0]      step_second_late;

  assign origin      = in_origin;
  assign axis_x      = in_axis_x;
  assign axis_y      = in_axis_y;
  assign axis_z      = in_axis_z;

  // Vertical edges: quad phases 1 and 3, and every phase of a cylinder's box
  assign x_first     = in_cylinder || in_phase[0];
  assign axis_first  = x_first ? axis_x : axis_y;
  assign step_first  = x_first ? step_x : step_y;
  assign axis_second = x_first ? axis_y : axis_x;
  assign step_second = x_first ? step_y : step_x;

  slv_delay #(
      .WIDTH    (96 + 64),
      .LATENCY  (FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_axis_first_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({axis_first, step_first}),
      .out_valid(),
      .out_data ({axis_first_late, step_first_late})
  );

  slv_delay #(
      .WIDTH    (96 + 64),
      .LATENCY  (2 * FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_axis_second_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({axis_second, step_second}),
      .out_valid(),
      .out_data ({axis_second_late, step_second_late})
  );

  for (genvar axis = 0; axis < 3; axis++) begin : g_base
    slv_fp_fma u_fma_z (
        .clk(clk),
        .en (1'b1),
        .a  (step_z),
        .b  (axis_z[axis]),
        .c  (origin[axis]),
        .y  (base[axis])
    );
  end

  for (genvar corner = 0; corner < 2; corner++) begin : g_corner
    for (genvar axis = 0; axis < 3; axis++) begin : g_axis
      slv_fp_fma u_fma_first (
          .clk(clk),
          .en (1'b1),
          .a  (step_first_late[corner]),
          .b  (axis_first_late[axis]),
          .c  (base[axis]),
          .y  (partial[corner][axis])
      );

      slv_fp_fma u_fma_second (
          .clk(clk),
          .en (1'b1),
          .a  (step_second_late[corner]),
          .b  (axis_second_late[axis]),
          .c  (partial[corner][axis]),
          .y  (corner_point[corner][axis])
      );
    end
  end

  // The previous phase's corners and those of phase 0 close the box's
  // bottom and top rings
  logic [PHASE_W-1:0] corner_phase;
  fp32_t [1:0][2:0] previous_point_q;
  fp32_t [1:0][2:0] first_point_q;

  slv_delay #(
      .WIDTH    (PHASE_W),
      .LATENCY  (CORNER_LATENCY),
      .GATE_DATA(1'b0)
  ) u_phase_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (in_phase),
      .out_valid(),
      .out_data (corner_phase)
  );

  always_ff @(posedge clk) begin
    previous_point_q <= corner_point;
    if (corner_phase == '0) begin
      first_point_q <= corner_point;
    end
  end

  // ---------------------------------------------------------------------------
  // Edge plane through the eye: N = M x A, from the middle sum
  // ---------------------------------------------------------------------------
  // A is the edge's axis, signed as the step from the phase's first corner to
  // its second, so N has the orientation of C_k x C_(k+1)
  fp32_t [2:0] edge_middle;
  fp32_t [2:0] edge_axis;
  fp32_t [2:0] cross_product;
  fp32_t [2:0] edge_normal;
  fp32_t [2:0] middle_late;
  fp32_t [2:0] edge_axis_late;

  assign edge_middle = partial[0];

  for (genvar axis = 0; axis < 3; axis++) begin : g_edge_axis
    assign edge_axis[axis] = step_second_late[1][31] ? negate(
        axis_second_late[axis]
    ) : axis_second_late[axis];
  end

  slv_delay #(
      .WIDTH    (2 * 96),
      .LATENCY  (FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_middle_mul_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({edge_middle, edge_axis}),
      .out_valid(),
      .out_data ({middle_late, edge_axis_late})
  );

  slv_fp_mul u_cross_x (
      .clk(clk),
      .en (1'b1),
      .a  (edge_middle[0]),
      .b  (edge_axis[1]),
      .y  (cross_product[2])
  );

  slv_fp_mul u_cross_y (
      .clk(clk),
      .en (1'b1),
      .a  (edge_middle[2]),
      .b  (edge_axis[0]),
      .y  (cross_product[1])
  );

  slv_fp_mul u_cross_z (
      .clk(clk),
      .en (1'b1),
      .a  (edge_middle[1]),
      .b  (edge_axis[2]),
      .y  (cross_product[0])
  );

  slv_fp_fma u_normal_x (
      .clk(clk),
      .en (1'b1),
      .a  (middle_late[1]),
      .b  (edge_axis_late[0]),
      .c  (negate(cross_product[2])),
      .y  (edge_normal[2])
  );

  slv_fp_fma u_normal_y (
      .clk(clk),
      .en (1'b1),
      .a  (middle_late[0]),
      .b  (edge_axis_late[2]),
      .c  (negate(cross_product[1])),
      .y  (edge_normal[1])
  );

  slv_fp_fma u_normal_z (
      .clk(clk),
      .en (1'b1),
      .a  (middle_late[2]),
      .b  (edge_axis_late[1]),
      .c  (negate(cross_product[0])),
      .y  (edge_normal[0])
  );

  // ---------------------------------------------------------------------------
  // Projections of both corners, near-plane crossings of three edges
  // ---------------------------------------------------------------------------
  // Crossing 0 is the edge between the phase's corners: quad edge k, or a
  // vertical edge of the box. It is taken from the middle sum one multiply-add
  // ahead of the corners and waits for them. Crossings 1 and 2 are the box's
  // bottom and top ring edges from the previous phase's vertex, and 3 and 4
  // those on to vertex 0.
  localparam int unsigned CROSSINGS = 5;

  fp32_t [          1:0][1:0] projected;
  fp32_t [CROSSINGS-1:0][1:0] crossing_point;
  fp32_t [          1:0]      middle_crossing;
  fp32_t [CROSSINGS-1:1][2:0] edge_first;
  fp32_t [CROSSINGS-1:1][2:0] edge_second;

  assign edge_first  = {corner_point[1], corner_point[0], previous_point_q[1], previous_point_q[0]};
  assign edge_second = {first_point_q[1], first_point_q[0], corner_point[1], corner_point[0]};

  for (genvar corner = 0; corner < 2; corner++) begin : g_project
    slv_binner_project u_project (
        .clk    (clk),
        .rst_n  (rst_n),
        .point  (corner_point[corner]),
        .tangent(projected[corner])
    );
  end

  slv_binner_clip #(
      .ALONG(1'b1)
  ) u_clip_middle (
      .clk     (clk),
      .rst_n   (rst_n),
      .first   (edge_middle),
      .second  (edge_axis),
      .crossing(middle_crossing)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_middle_crossing_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (middle_crossing),
      .out_valid(),
      .out_data (crossing_point[0])
  );

  for (genvar edge_index = 1; edge_index < CROSSINGS; edge_index++) begin : g_clip
    slv_binner_clip u_clip (
        .clk     (clk),
        .rst_n   (rst_n),
        .first   (edge_first[edge_index]),
        .second  (edge_second[edge_index]),
        .crossing(crossing_point[edge_index])
    );
  end

  // ---------------------------------------------------------------------------
  // Plane offset d = Z . O and the near-plane line
  // ---------------------------------------------------------------------------
  fp32_t       dot_first;
  fp32_t       dot_second;
  fp32_t       plane_offset;
  fp32_t       near_offset;
  fp32_t [1:0] dot_y_late;
  fp32_t [1:0] dot_z_late;
  fp32_t       near_z_late;

  slv_fp_mul u_dot_x (
      .clk(clk),
      .en (1'b1),
      .a  (in_axis_z.x),
      .b  (in_origin.x),
      .y  (dot_first)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_dot_y_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({in_axis_z.y, in_origin.y}),
      .out_valid(),
      .out_data (dot_y_late)
  );

  slv_fp_fma u_dot_y (
      .clk(clk),
      .en (1'b1),
      .a  (dot_y_late[1]),
      .b  (dot_y_late[0]),
      .c  (dot_first),
      .y  (dot_second)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (FP_MUL_LATENCY + FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_dot_z_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({in_axis_z.z, in_origin.z}),
      .out_valid(),
      .out_data (dot_z_late)
  );

  slv_fp_fma u_dot_z (
      .clk(clk),
      .en (1'b1),
      .a  (dot_z_late[1]),
      .b  (dot_z_late[0]),
      .c  (dot_second),
      .y  (plane_offset)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (PREP_DOT_LATENCY),
      .GATE_DATA(1'b0)
  ) u_near_z_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (in_axis_z.z),
      .out_valid(),
      .out_data (near_z_late)
  );

  slv_fp_add u_near (
      .clk(clk),
      .en (1'b1),
      .a  (near_z_late),
      .b  (scale_up(plane_offset)),
      .y  (near_offset)
  );

  // ---------------------------------------------------------------------------
  // Alignment of every path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    meta_t       meta;
    fp32_t [1:0] near_xy;
  } input_side_t;

  // Which of the phase's corners, the previous phase's and phase 0's lie in front
  typedef struct packed {
    logic [1:0] front;
    logic [1:0] front_previous;
    logic [1:0] front_first;
  } corner_side_t;

  input_side_t                       input_side;
  input_side_t                       input_aligned;
  corner_side_t                      corner_side;
  corner_side_t                      corner_aligned;
  logic         [          1:0]      front_q;
  logic         [          1:0]      front_first_q;
  fp32_t        [          2:0]      normal_aligned;
  fp32_t        [          1:0][1:0] projected_aligned;
  fp32_t        [CROSSINGS-1:0][1:0] crossing_aligned;
  logic         [          8:0]      plane_aligned;
  fp32_t                             near_aligned;
  logic                              aligned_valid;

  assign input_side.meta.phase    = in_phase;
  assign input_side.meta.slot     = in_slot;
  assign input_side.meta.layer    = in_layer;
  assign input_side.meta.opaque   = in_opaque;
  assign input_side.meta.cylinder = in_cylinder;
  assign input_side.near_xy       = {in_axis_z.x, in_axis_z.y};

  always_ff @(posedge clk) begin
    front_q <= corner_side.front;
    if (corner_phase == '0) begin
      front_first_q <= corner_side.front;
    end
  end

  assign corner_side.front          = {in_front(corner_point[1][0]), in_front(corner_point[0][0])};
  assign corner_side.front_previous = front_q;
  assign corner_side.front_first    = front_first_q;

  slv_delay #(
      .WIDTH  ($bits(input_side_t)),
      .LATENCY(ALIGN_LATENCY)
  ) u_input_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (input_side),
      .out_valid(aligned_valid),
      .out_data (input_aligned)
  );

  slv_delay #(
      .WIDTH    ($bits(corner_side_t)),
      .LATENCY  (ALIGN_LATENCY - CORNER_LATENCY),
      .GATE_DATA(1'b0)
  ) u_corner_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (corner_side),
      .out_valid(),
      .out_data (corner_aligned)
  );

  slv_delay #(
      .WIDTH    (96),
      .LATENCY  (ALIGN_LATENCY - CORNER_LATENCY + FP_FMA_LATENCY - PREP_EDGE_LATENCY),
      .GATE_DATA(1'b0)
  ) u_edge_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (edge_normal),
      .out_valid(),
      .out_data (normal_aligned)
  );

  slv_delay #(
      .WIDTH    (128),
      .LATENCY  (ALIGN_LATENCY - CORNER_LATENCY - PREP_PROJECT_LATENCY),
      .GATE_DATA(1'b0)
  ) u_project_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (projected),
      .out_valid(),
      .out_data (projected_aligned)
  );

  slv_delay #(
      .WIDTH    (CROSSINGS * 64),
      .LATENCY  (ALIGN_LATENCY - CORNER_LATENCY - PREP_CLIP_LATENCY),
      .GATE_DATA(1'b0)
  ) u_crossing_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (crossing_point),
      .out_valid(),
      .out_data (crossing_aligned)
  );

  slv_delay #(
      .WIDTH    (9),
      .LATENCY  (ALIGN_LATENCY - PREP_DOT_LATENCY),
      .GATE_DATA(1'b0)
  ) u_plane_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (plane_offset[31:23]),
      .out_valid(),
      .out_data (plane_aligned)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (ALIGN_LATENCY - PREP_NEAR_LATENCY),
      .GATE_DATA(1'b0)
  ) u_near_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (near_offset),
      .out_valid(),
      .out_data (near_aligned)
  );

  // ---------------------------------------------------------------------------
  // Orientation and scaling, interior on the non-positive side
  // ---------------------------------------------------------------------------
  // Values: edge a, b, c, near a, b, c, the two projected corners, then the
  // three crossings scaled onto the tangent plane, each point as x then y
  localparam int unsigned LINE_VALUES = 6;
  localparam int unsigned POINTS = 2 + CROSSINGS;
  localparam int unsigned FIXED_VALUES = LINE_VALUES + 2 * POINTS;

  logic                            flip;
  logic                            plane_through_eye;
  logic         [             7:0] edge_top;
  logic         [             7:0] near_top;
  fp32_t        [FIXED_VALUES-1:0] scaled_s1;
  meta_t                           meta_s1;
  logic                            valid_s1;
  corner_side_t                    corner_s1;
  logic                            plane_through_eye_s1;

  assign flip = plane_aligned[8];
  assign plane_through_eye = plane_aligned[7:0] == '0;
  assign edge_top = (normal_aligned[2][30:23] > normal_aligned[1][30:23]) ?
      normal_aligned[2][30:23] : normal_aligned[1][30:23];
  assign near_top = (input_aligned.near_xy[1][30:23] > input_aligned.near_xy[0][30:23]) ?
      input_aligned.near_xy[1][30:23] : input_aligned.near_xy[0][30:23];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= aligned_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (aligned_valid) begin
      scaled_s1[0] <= rescale(normal_aligned[2], edge_top, flip);
      scaled_s1[1] <= rescale(normal_aligned[1], edge_top, flip);
      scaled_s1[2] <= (edge_top == '0) ? {normal_aligned[0][31] ^ flip, 8'hFF, 23'b0} : rescale(
          normal_aligned[0], edge_top, flip
      );
      scaled_s1[3] <= plane_through_eye ? FP32_ZERO : rescale(
          input_aligned.near_xy[1], near_top, flip
      );
      scaled_s1[4] <= plane_through_eye ? FP32_ZERO : rescale(
          input_aligned.near_xy[0], near_top, flip
      );
      scaled_s1[5] <= plane_through_eye ? FP32_ZERO : rescale(near_aligned, near_top, flip);
      for (int corner = 0; corner < 2; corner++) begin
        scaled_s1[LINE_VALUES+2*corner]   <= projected_aligned[corner][1];
        scaled_s1[LINE_VALUES+2*corner+1] <= projected_aligned[corner][0];
      end
      for (int edge_index = 0; edge_index < CROSSINGS; edge_index++) begin
        scaled_s1[LINE_VALUES+4+2*edge_index]   <= scale_up(crossing_aligned[edge_index][1]);
        scaled_s1[LINE_VALUES+4+2*edge_index+1] <= scale_up(crossing_aligned[edge_index][0]);
      end
      meta_s1              <= input_aligned.meta;
      corner_s1            <= corner_aligned;
      plane_through_eye_s1 <= plane_through_eye;
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed point
  // ---------------------------------------------------------------------------
  logic [FIXED_VALUES-1:0][OFFSET_W-1:0] fixed_value;

  for (genvar value = 0; value < FIXED_VALUES; value++) begin : g_fixed
    localparam int unsigned INT_W = (value == 2 || value == 5) ? OFFSET_INT_W :
        (value < LINE_VALUES) ? COEF_INT_W : TANGENT_INT_W;
    logic signed [INT_W+POINT_FRAC_W-1:0] converted;

    // Saturation is the wanted result, so the overflow flag goes unused
    /* verilator lint_off PINCONNECTEMPTY */
    slv_fp_to_fixed #(
        .INT_W (INT_W),
        .FRAC_W(POINT_FRAC_W)
    ) u_convert (
        .clk     (clk),
        .en      (1'b1),
        .a       (scaled_s1[value]),
        .y       (converted),
        .overflow()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign fixed_value[value] = OFFSET_W'(converted);
  end

  typedef struct packed {
    meta_t        meta;
    corner_side_t corner;
    logic         plane_through_eye;
  } fixed_side_t;

  fixed_side_t fixed_side;
  logic        fixed_valid;

  slv_delay #(
      .WIDTH  ($bits(fixed_side_t)),
      .LATENCY(FP_TO_FIXED_LATENCY)
  ) u_fixed_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s1),
      .in_data  ({meta_s1, corner_s1, plane_through_eye_s1}),
      .out_valid(fixed_valid),
      .out_data (fixed_side)
  );

  // ---------------------------------------------------------------------------
  // Box of the phase's points
  // ---------------------------------------------------------------------------
  localparam tangent_t TANGENT_HIGH = {1'b0, {(TANGENT_W - 1) {1'b1}}};
  localparam tangent_t TANGENT_LOW = {1'b1, {(TANGENT_W - 1) {1'b0}}};
  localparam box_t BOX_EMPTY = '{
      x_min: TANGENT_HIGH,
      x_max: TANGENT_LOW,
      y_min: TANGENT_HIGH,
      y_max: TANGENT_LOW
  };

  tangent_t [POINTS-1:0][1:0] candidate;
  logic     [POINTS-1:0]      candidate_valid;
  logic                       ring;
  logic                       ring_close;
  box_t                       phase_box;

  for (genvar point = 0; point < POINTS; point++) begin : g_candidate
    assign candidate[point][0] = tangent_t'(fixed_value[LINE_VALUES+2*point]);
    assign candidate[point][1] = tangent_t'(fixed_value[LINE_VALUES+2*point+1]);
  end

  // Corners in front, and edges whose ends lie on either side of the near plane
  assign ring = fixed_side.meta.cylinder && (fixed_side.meta.phase != '0);
  assign ring_close = fixed_side.meta.cylinder && (fixed_side.meta.phase == PHASE_W'(PHASES - 1));
  assign candidate_valid[0] = fixed_side.corner.front[0];
  assign candidate_valid[1] = fixed_side.meta.cylinder && fixed_side.corner.front[1];
  assign candidate_valid[2] = fixed_side.corner.front[0] != fixed_side.corner.front[1];
  assign candidate_valid[3] = ring &&
      (fixed_side.corner.front_previous[0] != fixed_side.corner.front[0]);
  assign candidate_valid[4] = ring &&
      (fixed_side.corner.front_previous[1] != fixed_side.corner.front[1]);
  assign candidate_valid[5] = ring_close &&
      (fixed_side.corner.front[0] != fixed_side.corner.front_first[0]);
  assign candidate_valid[6] = ring_close &&
      (fixed_side.corner.front[1] != fixed_side.corner.front_first[1]);

  always_comb begin
    phase_box = BOX_EMPTY;
    for (int point = 0; point < POINTS; point++) begin
      if (candidate_valid[point]) begin
        if (candidate[point][0] < phase_box.x_min) phase_box.x_min = candidate[point][0];
        if (candidate[point][0] > phase_box.x_max) phase_box.x_max = candidate[point][0];
        if (candidate[point][1] < phase_box.y_min) phase_box.y_min = candidate[point][1];
        if (candidate[point][1] > phase_box.y_max) phase_box.y_max = candidate[point][1];
      end
    end
  end

  typedef struct packed {
    meta_t meta;
    logic  any_front;
    logic  plane_through_eye;
    box_t  box;
    edge_t edge_line;
    edge_t near_line;
  } phase_t;

  phase_t phase_q;
  logic   phase_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_q <= 1'b0;
    end else begin
      phase_valid_q <= fixed_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fixed_valid) begin
      phase_q.meta <= fixed_side.meta;
      phase_q.any_front <= |fixed_side.corner.front;
      phase_q.plane_through_eye <= fixed_side.plane_through_eye;
      phase_q.box <= phase_box;
      phase_q.edge_line <= '{
          a: coef_t'(fixed_value[0]),
          b: coef_t'(fixed_value[1]),
          c: offset_t'(fixed_value[2])
      };
      phase_q.near_line <= '{
          a: coef_t'(fixed_value[3]),
          b: coef_t'(fixed_value[4]),
          c: offset_t'(fixed_value[5])
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Record assembly over the phases
  // ---------------------------------------------------------------------------
  // A cylinder's bound alone decides, so its edges pass every box
  localparam edge_t EDGE_OPEN = '{a: '0, b: '0, c: {1'b0, {(OFFSET_W - 1) {1'b1}}}};

  box_t              bound_q;
  box_t              bound_next;
  edge_t [EDGES-1:0] edge_q;
  edge_t [EDGES-1:0] edge_next;
  logic              behind_q;
  logic              behind_next;
  logic              first_phase;

  logic              last_phase;

  assign first_phase = phase_q.meta.phase == '0;
  assign last_phase  = phase_q.meta.phase == PHASE_W'(PHASES - 1);

  always_comb begin
    bound_next = first_phase ? BOX_EMPTY : bound_q;
    if (phase_q.box.x_min < bound_next.x_min) bound_next.x_min = phase_q.box.x_min;
    if (phase_q.box.x_max > bound_next.x_max) bound_next.x_max = phase_q.box.x_max;
    if (phase_q.box.y_min < bound_next.y_min) bound_next.y_min = phase_q.box.y_min;
    if (phase_q.box.y_max > bound_next.y_max) bound_next.y_max = phase_q.box.y_max;
    behind_next = (first_phase || behind_q) && !phase_q.any_front;
    edge_next   = edge_q;
    for (int index = 0; index < QUAD_EDGES; index++) begin
      if (phase_q.meta.phase == PHASE_W'(index)) begin
        edge_next[index] = phase_q.meta.cylinder ? EDGE_OPEN : phase_q.edge_line;
      end
    end
    edge_next[QUAD_EDGES] = phase_q.meta.cylinder ? EDGE_OPEN : phase_q.near_line;
  end

  always_ff @(posedge clk) begin
    if (phase_valid_q) begin
      bound_q  <= bound_next;
      edge_q   <= edge_next;
      behind_q <= behind_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= phase_valid_q && last_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_valid_q && last_phase) begin
      record_slot <= phase_q.meta.slot;
      record.cylinder <= phase_q.meta.cylinder;
      record.never_listed <= behind_next;
      record.opaque <= phase_q.meta.opaque && !phase_q.meta.cylinder && !phase_q.plane_through_eye;
      record.layer <= phase_q.meta.layer;
      record.bound <= bound_next;
      record.edge_line <= edge_next;
    end
  end

endmodule
