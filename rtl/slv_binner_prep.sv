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

    // One corner phase of one layer per cycle, phases 0 to 3 in order
    input logic                    in_valid,
    input logic      [        1:0] in_phase,
    input slv_vec3_t               in_origin,
    input slv_vec3_t               in_axis_x,
    input slv_vec3_t               in_axis_y,
    input slv_vec3_t               in_axis_z,
    input fp32_t                   in_half_width,
    input fp32_t                   in_half_height,
    input logic      [ SLOT_W-1:0] in_slot,
    input logic      [LAYER_W-1:0] in_layer,
    input logic                    in_opaque,
    input logic                    in_cylinder,

    // Finished layer records
    output logic                       record_valid,
    output logic          [SLOT_W-1:0] record_slot,
    output layer_record_t              record
);

  // ---------------------------------------------------------------------------
  // Path latencies
  // ---------------------------------------------------------------------------
  localparam int unsigned CORNER_LATENCY = 2 * FP_FMA_LATENCY;
  localparam int unsigned EDGE_LATENCY = FP_MUL_LATENCY + FP_FMA_LATENCY;
  localparam int unsigned PROJECT_LATENCY = FP_RECIP_LATENCY + FP_MUL_LATENCY;
  localparam int unsigned CLIP_LATENCY = FP_ADD_LATENCY + FP_RECIP_LATENCY + FP_MUL_LATENCY +
      FP_FMA_LATENCY;
  localparam int unsigned FIRST_BRANCH = (EDGE_LATENCY > PROJECT_LATENCY) ?
      EDGE_LATENCY : PROJECT_LATENCY;
  localparam int unsigned BRANCH_LATENCY = (FIRST_BRANCH > CLIP_LATENCY) ?
      FIRST_BRANCH : CLIP_LATENCY;
  localparam int unsigned DOT_LATENCY = FP_MUL_LATENCY + 2 * FP_FMA_LATENCY;
  localparam int unsigned NEAR_LATENCY = DOT_LATENCY + FP_ADD_LATENCY;
  localparam int unsigned ALIGN_LATENCY = (CORNER_LATENCY + BRANCH_LATENCY > NEAR_LATENCY) ?
      CORNER_LATENCY + BRANCH_LATENCY : NEAR_LATENCY;

  typedef struct packed {
    logic [1:0]         phase;
    logic [SLOT_W-1:0]  slot;
    logic [LAYER_W-1:0] layer;
    logic               opaque;
    logic               cylinder;
  } meta_t;

  function automatic fp32_t negate(fp32_t value);
    return {!value[31], value[30:0]};
  endfunction

  // Multiply by 2^10, exact unless it overflows
  function automatic fp32_t scale_up(fp32_t value);
    if (value[30:23] == '0) return FP32_ZERO;
    if (value[30:23] >= 8'(255 - NEAR_EXP_SHIFT)) return {value[31], 8'hFF, 23'b0};
    return {value[31], value[30:23] + 8'(NEAR_EXP_SHIFT), value[22:0]};
  endfunction

  // Divide by 2, flushing to zero below the normal range
  function automatic fp32_t halve(fp32_t value);
    if (value[30:23] <= 8'd1) return FP32_ZERO;
    return {value[31], value[30:23] - 8'd1, value[22:0]};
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
  // Corners k and k + 1: O + sy hh Y, then + sx hw X
  // ---------------------------------------------------------------------------
  // Corner k runs top left, top right, bottom right, bottom left
  logic [3:0] sign_x;
  logic [3:0] sign_y;

  assign sign_x = 4'b1001;
  assign sign_y = 4'b1100;

  logic  [1:0][1:0] corner_index;
  fp32_t [1:0]      step_y;
  fp32_t [1:0]      step_x;

  assign corner_index[0] = in_phase;
  assign corner_index[1] = in_phase + 2'd1;

  for (genvar corner = 0; corner < 2; corner++) begin : g_steps
    assign step_y[corner] = sign_y[corner_index[corner]] ? negate(in_half_height) : in_half_height;
    assign step_x[corner] = sign_x[corner_index[corner]] ? negate(in_half_width) : in_half_width;
  end

  // Vector views, element [2] is x, [1] is y and [0] is z
  fp32_t [2:0]      origin;
  fp32_t [2:0]      axis_x;
  fp32_t [2:0]      axis_y;
  fp32_t [1:0][2:0] partial;
  fp32_t [1:0][2:0] corner_point;
  fp32_t [2:0]      axis_x_late;
  fp32_t [1:0]      step_x_late;

  assign origin = in_origin;
  assign axis_x = in_axis_x;
  assign axis_y = in_axis_y;

  slv_binner_align #(
      .WIDTH  (96 + 64),
      .LATENCY(FP_FMA_LATENCY)
  ) u_axis_x_delay (
      .clk     (clk),
      .in_data ({axis_x, step_x}),
      .out_data({axis_x_late, step_x_late})
  );

  for (genvar corner = 0; corner < 2; corner++) begin : g_corner
    for (genvar axis = 0; axis < 3; axis++) begin : g_axis
      slv_fp_fma u_fma_y (
          .clk(clk),
          .en (1'b1),
          .a  (step_y[corner]),
          .b  (axis_y[axis]),
          .c  (origin[axis]),
          .y  (partial[corner][axis])
      );

      slv_fp_fma u_fma_x (
          .clk(clk),
          .en (1'b1),
          .a  (step_x_late[corner]),
          .b  (axis_x_late[axis]),
          .c  (partial[corner][axis]),
          .y  (corner_point[corner][axis])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Edge plane through the eye: N = C_k x C_(k+1)
  // ---------------------------------------------------------------------------
  fp32_t [2:0]      cross_product;
  fp32_t [2:0]      edge_normal;
  fp32_t [1:0][2:0] corner_late;


  slv_binner_align #(
      .WIDTH  (2 * 96),
      .LATENCY(FP_MUL_LATENCY)
  ) u_corner_mul_delay (
      .clk     (clk),
      .in_data (corner_point),
      .out_data(corner_late)
  );

  slv_fp_mul u_cross_x (
      .clk(clk),
      .en (1'b1),
      .a  (corner_point[0][0]),
      .b  (corner_point[1][1]),
      .y  (cross_product[2])
  );

  slv_fp_mul u_cross_y (
      .clk(clk),
      .en (1'b1),
      .a  (corner_point[0][2]),
      .b  (corner_point[1][0]),
      .y  (cross_product[1])
  );

  slv_fp_mul u_cross_z (
      .clk(clk),
      .en (1'b1),
      .a  (corner_point[0][1]),
      .b  (corner_point[1][2]),
      .y  (cross_product[0])
  );

  slv_fp_fma u_normal_x (
      .clk(clk),
      .en (1'b1),
      .a  (corner_late[0][1]),
      .b  (corner_late[1][0]),
      .c  (negate(cross_product[2])),
      .y  (edge_normal[2])
  );

  slv_fp_fma u_normal_y (
      .clk(clk),
      .en (1'b1),
      .a  (corner_late[0][0]),
      .b  (corner_late[1][2]),
      .c  (negate(cross_product[1])),
      .y  (edge_normal[1])
  );

  slv_fp_fma u_normal_z (
      .clk(clk),
      .en (1'b1),
      .a  (corner_late[0][2]),
      .b  (corner_late[1][1]),
      .c  (negate(cross_product[0])),
      .y  (edge_normal[0])
  );

  // ---------------------------------------------------------------------------
  // Projection of corner k: (x, y) / -z
  // ---------------------------------------------------------------------------
  fp32_t       inverse_depth;
  fp32_t [1:0] corner_xy_late;
  fp32_t [1:0] projected;

  slv_fp_recip u_recip (
      .clk(clk),
      .en (1'b1),
      .a  (negate(corner_point[0][0])),
      .y  (inverse_depth)
  );

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(FP_RECIP_LATENCY)
  ) u_corner_recip_delay (
      .clk     (clk),
      .in_data ({corner_point[0][2], corner_point[0][1]}),
      .out_data(corner_xy_late)
  );

  for (genvar axis = 0; axis < 2; axis++) begin : g_project
    slv_fp_mul u_mul (
        .clk(clk),
        .en (1'b1),
        .a  (corner_xy_late[axis]),
        .b  (inverse_depth),
        .y  (projected[axis])
    );
  end

  // ---------------------------------------------------------------------------
  // Where edge k crosses the near plane: C_k + s (C_(k+1) - C_k), with
  // s = (z_k + 2^-10) / (z_k - z_(k+1)), then scaled by 2^10 onto the tangent plane
  // ---------------------------------------------------------------------------
  fp32_t       depth_step;
  fp32_t       depth_to_near;
  fp32_t [1:0] edge_step;
  fp32_t       inverse_step;
  fp32_t       crossing_fraction;
  fp32_t [1:0] crossing_point;
  fp32_t       near_depth_late;
  fp32_t [1:0] edge_step_late;
  fp32_t [1:0] crossing_base_late;

  slv_fp_add u_depth_step (
      .clk(clk),
      .en (1'b1),
      .a  (corner_point[0][0]),
      .b  (negate(corner_point[1][0])),
      .y  (depth_step)
  );

  slv_fp_add u_depth_near (
      .clk(clk),
      .en (1'b1),
      .a  (corner_point[0][0]),
      .b  (NEAR_DISTANCE),
      .y  (depth_to_near)
  );

  for (genvar axis = 0; axis < 2; axis++) begin : g_edge_step
    slv_fp_add u_step (
        .clk(clk),
        .en (1'b1),
        .a  (corner_point[1][2-axis]),
        .b  (negate(corner_point[0][2-axis])),
        .y  (edge_step[axis])
    );
  end

  slv_fp_recip u_step_recip (
      .clk(clk),
      .en (1'b1),
      .a  (depth_step),
      .y  (inverse_step)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(FP_RECIP_LATENCY)
  ) u_near_depth_delay (
      .clk     (clk),
      .in_data (depth_to_near),
      .out_data(near_depth_late)
  );

  slv_fp_mul u_fraction (
      .clk(clk),
      .en (1'b1),
      .a  (near_depth_late),
      .b  (inverse_step),
      .y  (crossing_fraction)
  );

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(FP_RECIP_LATENCY + FP_MUL_LATENCY)
  ) u_edge_step_delay (
      .clk     (clk),
      .in_data (edge_step),
      .out_data(edge_step_late)
  );

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(FP_ADD_LATENCY + FP_RECIP_LATENCY + FP_MUL_LATENCY)
  ) u_crossing_base_delay (
      .clk     (clk),
      .in_data ({corner_point[0][2], corner_point[0][1]}),
      .out_data(crossing_base_late)
  );

  for (genvar axis = 0; axis < 2; axis++) begin : g_crossing
    slv_fp_fma u_point (
        .clk(clk),
        .en (1'b1),
        .a  (crossing_fraction),
        .b  (edge_step_late[axis]),
        .c  (crossing_base_late[1-axis]),
        .y  (crossing_point[axis])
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

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(FP_MUL_LATENCY)
  ) u_dot_y_delay (
      .clk     (clk),
      .in_data ({in_axis_z.y, in_origin.y}),
      .out_data(dot_y_late)
  );

  slv_fp_fma u_dot_y (
      .clk(clk),
      .en (1'b1),
      .a  (dot_y_late[1]),
      .b  (dot_y_late[0]),
      .c  (dot_first),
      .y  (dot_second)
  );

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(FP_MUL_LATENCY + FP_FMA_LATENCY)
  ) u_dot_z_delay (
      .clk     (clk),
      .in_data ({in_axis_z.z, in_origin.z}),
      .out_data(dot_z_late)
  );

  slv_fp_fma u_dot_z (
      .clk(clk),
      .en (1'b1),
      .a  (dot_z_late[1]),
      .b  (dot_z_late[0]),
      .c  (dot_second),
      .y  (plane_offset)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(DOT_LATENCY)
  ) u_near_z_delay (
      .clk     (clk),
      .in_data (in_axis_z.z),
      .out_data(near_z_late)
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

  typedef struct packed {
    logic front_first;
    logic front_second;
  } corner_side_t;

  input_side_t        input_side;
  input_side_t        input_aligned;
  corner_side_t       corner_side;
  corner_side_t       corner_aligned;
  fp32_t        [2:0] normal_aligned;
  fp32_t        [1:0] projected_aligned;
  fp32_t        [1:0] crossing_aligned;
  logic         [8:0] plane_aligned;
  fp32_t              near_aligned;
  logic               aligned_valid;

  assign input_side.meta.phase    = in_phase;
  assign input_side.meta.slot     = in_slot;
  assign input_side.meta.layer    = in_layer;
  assign input_side.meta.opaque   = in_opaque;
  assign input_side.meta.cylinder = in_cylinder;
  assign input_side.near_xy       = {in_axis_z.x, in_axis_z.y};

  assign corner_side.front_first  = in_front(corner_point[0][0]);
  assign corner_side.front_second = in_front(corner_point[1][0]);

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

  slv_binner_align #(
      .WIDTH  ($bits(corner_side_t)),
      .LATENCY(ALIGN_LATENCY - CORNER_LATENCY)
  ) u_corner_align (
      .clk     (clk),
      .in_data (corner_side),
      .out_data(corner_aligned)
  );

  slv_binner_align #(
      .WIDTH  (96),
      .LATENCY(ALIGN_LATENCY - CORNER_LATENCY - EDGE_LATENCY)
  ) u_edge_align (
      .clk     (clk),
      .in_data (edge_normal),
      .out_data(normal_aligned)
  );

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(ALIGN_LATENCY - CORNER_LATENCY - PROJECT_LATENCY)
  ) u_project_align (
      .clk     (clk),
      .in_data (projected),
      .out_data(projected_aligned)
  );

  slv_binner_align #(
      .WIDTH  (64),
      .LATENCY(ALIGN_LATENCY - CORNER_LATENCY - CLIP_LATENCY)
  ) u_crossing_align (
      .clk     (clk),
      .in_data (crossing_point),
      .out_data(crossing_aligned)
  );

  slv_binner_align #(
      .WIDTH  (9),
      .LATENCY(ALIGN_LATENCY - DOT_LATENCY)
  ) u_plane_align (
      .clk     (clk),
      .in_data (plane_offset[31:23]),
      .out_data(plane_aligned)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(ALIGN_LATENCY - NEAR_LATENCY)
  ) u_near_align (
      .clk     (clk),
      .in_data (near_offset),
      .out_data(near_aligned)
  );

  // ---------------------------------------------------------------------------
  // Orientation and scaling, interior on the non-positive side
  // ---------------------------------------------------------------------------
  localparam int unsigned FIXED_VALUES = 10;

  logic                     flip;
  logic                     plane_through_eye;
  logic  [             7:0] edge_top;
  logic  [             7:0] near_top;
  fp32_t [FIXED_VALUES-1:0] scaled_s1;
  meta_t                    meta_s1;
  logic                     valid_s1;
  logic                     front_first_s1;
  logic                     front_second_s1;
  logic                     plane_through_eye_s1;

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

  // Values: edge a, b, c, near a, b, c, then tangents of the corner and the two scaled corners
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
      scaled_s1[6] <= projected_aligned[1];
      scaled_s1[7] <= projected_aligned[0];
      scaled_s1[8] <= scale_up(crossing_aligned[0]);
      scaled_s1[9] <= scale_up(crossing_aligned[1]);
      meta_s1 <= input_aligned.meta;
      front_first_s1 <= corner_aligned.front_first;
      front_second_s1 <= corner_aligned.front_second;
      plane_through_eye_s1 <= plane_through_eye;
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed point
  // ---------------------------------------------------------------------------
  logic [FIXED_VALUES-1:0][OFFSET_W-1:0] fixed_value;

  for (genvar value = 0; value < FIXED_VALUES; value++) begin : g_fixed
    localparam int unsigned INT_W = (value == 2 || value == 5) ? OFFSET_INT_W :
        (value < 6) ? COEF_INT_W : TANGENT_INT_W;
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
    meta_t meta;
    logic  front_first;
    logic  front_second;
    logic  plane_through_eye;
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
      .in_data  ({meta_s1, front_first_s1, front_second_s1, plane_through_eye_s1}),
      .out_valid(fixed_valid),
      .out_data (fixed_side)
  );

  // ---------------------------------------------------------------------------
  // Record assembly over the four phases
  // ---------------------------------------------------------------------------
  localparam tangent_t TANGENT_HIGH = {1'b0, {(TANGENT_W - 1) {1'b1}}};
  localparam tangent_t TANGENT_LOW = {1'b1, {(TANGENT_W - 1) {1'b0}}};

  box_t                      bound_q;
  box_t                      bound_next;
  edge_t    [EDGES-1:0]      edge_q;
  edge_t    [EDGES-1:0]      edge_next;
  logic                      behind_q;
  logic                      behind_next;
  logic                      first_phase;
  logic                      crossing;
  tangent_t [      1:0][1:0] candidate;
  logic     [      1:0]      candidate_valid;

  assign first_phase = fixed_side.meta.phase == 2'd0;
  assign crossing    = fixed_side.front_first != fixed_side.front_second;

  // Projected corner when in front, and the edge's crossing of the near plane
  for (genvar point = 0; point < 2; point++) begin : g_candidate
    assign candidate[point][0] = tangent_t'(fixed_value[6+2*point]);
    assign candidate[point][1] = tangent_t'(fixed_value[7+2*point]);
  end

  assign candidate_valid = {crossing, fixed_side.front_first};

  always_comb begin
    bound_next = first_phase ?
    '{x_min: TANGENT_HIGH, x_max: TANGENT_LOW, y_min: TANGENT_HIGH, y_max: TANGENT_LOW}
    : bound_q;
    behind_next = (first_phase || behind_q) && !fixed_side.front_first;
    edge_next = edge_q;
    for (int point = 0; point < 2; point++) begin
      if (candidate_valid[point]) begin
        if (candidate[point][0] < bound_next.x_min) bound_next.x_min = candidate[point][0];
        if (candidate[point][0] > bound_next.x_max) bound_next.x_max = candidate[point][0];
        if (candidate[point][1] < bound_next.y_min) bound_next.y_min = candidate[point][1];
        if (candidate[point][1] > bound_next.y_max) bound_next.y_max = candidate[point][1];
      end
    end
    for (int index = 0; index < QUAD_EDGES; index++) begin
      if (fixed_side.meta.phase == 2'(index)) begin
        edge_next[index].a = coef_t'(fixed_value[0]);
        edge_next[index].b = coef_t'(fixed_value[1]);
        edge_next[index].c = offset_t'(fixed_value[2]);
      end
    end
    edge_next[QUAD_EDGES].a = coef_t'(fixed_value[3]);
    edge_next[QUAD_EDGES].b = coef_t'(fixed_value[4]);
    edge_next[QUAD_EDGES].c = offset_t'(fixed_value[5]);
  end

  always_ff @(posedge clk) begin
    if (fixed_valid) begin
      bound_q  <= bound_next;
      edge_q   <= edge_next;
      behind_q <= behind_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= fixed_valid && (fixed_side.meta.phase == 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (fixed_valid && (fixed_side.meta.phase == 2'd3)) begin
      record_slot <= fixed_side.meta.slot;
      record.always_listed <= fixed_side.meta.cylinder;
      record.never_listed <= !fixed_side.meta.cylinder && behind_next;
      record.opaque        <= fixed_side.meta.opaque && !fixed_side.meta.cylinder &&
                              !fixed_side.plane_through_eye;
      record.layer <= fixed_side.meta.layer;
      record.bound <= bound_next;
      record.edge_line <= edge_next;
    end
  end

endmodule
