// =============================================================================
// slv_binner_extent.sv : box extents and range limits of every layer
// =============================================================================

module slv_binner_extent
  import slv_pkg::*;
  import slv_binner_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic  [MAX_LAYERS-1:0] layer_cylinder,
    input fp32_t [MAX_LAYERS-1:0] layer_size_a,
    input fp32_t [MAX_LAYERS-1:0] layer_size_b,
    input fp32_t [MAX_LAYERS-1:0] layer_size_c,

    output extent_t [MAX_LAYERS-1:0] extent,
    output limit_t  [MAX_LAYERS-1:0] limit
);

  localparam int unsigned INDEX_W = $clog2(MAX_LAYERS);
  localparam int unsigned HEIGHT_LATENCY = FP_RECIP_LATENCY + FP_MUL_LATENCY;
  localparam int unsigned HEIGHT_LIMIT_LATENCY = HEIGHT_LATENCY + FP_ADD_LATENCY;
  localparam int unsigned DEPTH_LATENCY = FP_FMA_LATENCY + 1 + FP_MUL_LATENCY;
  localparam int unsigned RESULT_LATENCY = EXTENT_LATENCY - 3;

  function automatic fp32_t halve(fp32_t value);
    if (value[30:23] <= 8'd1) return FP32_ZERO;
    return {value[31], value[30:23] - 8'd1, value[22:0]};
  endfunction

  // min(value, 1) for any value that is not NaN
  function automatic fp32_t clamp_one(fp32_t value);
    if (!value[31] && (value[30:0] > FP32_ONE[30:0])) return FP32_ONE;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Layer in turn, selected and then prepared as operands, for timing
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic               cylinder;
    fp32_t              quad_half_x;
    fp32_t              quad_half_y;
  } side_t;

  logic  [INDEX_W-1:0] index_q;
  logic  [INDEX_W-1:0] index_s0;
  logic                cylinder_s0;
  fp32_t               size_a_s0;
  fp32_t               size_b_s0;
  fp32_t               aspect_s0;
  side_t               side_s1;
  fp32_t               radius_s1;
  fp32_t               half_angle_s1;
  fp32_t               quarter_angle_s1;
  fp32_t               width_factor_s1;
  fp32_t               aspect_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (index_q == INDEX_W'(MAX_LAYERS - 1)) begin
      index_q <= '0;
    end else begin
      index_q <= index_q + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    index_s0 <= index_q;
    cylinder_s0 <= layer_cylinder[index_q];
    size_a_s0 <= layer_size_a[index_q];
    size_b_s0 <= layer_size_b[index_q];
    aspect_s0 <= layer_size_c[index_q];
    side_s1 <= '{
        index: index_s0,
        cylinder: cylinder_s0,
        quad_half_x: halve(size_a_s0),
        quad_half_y: halve(size_b_s0)
    };
    radius_s1 <= size_a_s0;
    half_angle_s1 <= halve(size_b_s0);
    quarter_angle_s1 <= halve(halve(size_b_s0));
    width_factor_s1 <= clamp_one(halve(size_b_s0));
    aspect_s1 <= aspect_s0;
  end

  // ---------------------------------------------------------------------------
  // Cylinder: r min(a, 1), r a / aspect and r min(a^2 / 2 - 1, 1), a the half angle
  // ---------------------------------------------------------------------------
  fp32_t inverse_aspect;
  fp32_t radius_angle;
  fp32_t radius_angle_late;
  fp32_t half_height;
  fp32_t half_width;
  fp32_t chord_cosine;
  fp32_t chord_clamped_q;
  fp32_t radius_late;
  fp32_t far_depth;

  slv_fp_recip u_inverse_aspect (
      .clk(clk),
      .en (1'b1),
      .a  (aspect_s1),
      .y  (inverse_aspect)
  );

  slv_fp_mul u_radius_angle (
      .clk(clk),
      .en (1'b1),
      .a  (radius_s1),
      .b  (half_angle_s1),
      .y  (radius_angle)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (FP_RECIP_LATENCY - FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_radius_angle_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (radius_angle),
      .out_valid(),
      .out_data (radius_angle_late)
  );

  slv_fp_mul u_half_height (
      .clk(clk),
      .en (1'b1),
      .a  (radius_angle_late),
      .b  (inverse_aspect),
      .y  (half_height)
  );

  slv_fp_mul u_half_width (
      .clk(clk),
      .en (1'b1),
      .a  (radius_s1),
      .b  (width_factor_s1),
      .y  (half_width)
  );

  // 1 - a^2 / 2 bounds the cosine from below, so its negative bounds the chord
  slv_fp_fma u_chord (
      .clk(clk),
      .en (1'b1),
      .a  (half_angle_s1),
      .b  (quarter_angle_s1),
      .c  (FP32_MINUS_ONE),
      .y  (chord_cosine)
  );

  always_ff @(posedge clk) begin
    chord_clamped_q <= clamp_one(chord_cosine);
  end

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (FP_FMA_LATENCY + 1),
      .GATE_DATA(1'b0)
  ) u_radius_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (radius_s1),
      .out_valid(),
      .out_data (radius_late)
  );

  slv_fp_mul u_far_depth (
      .clk(clk),
      .en (1'b1),
      .a  (radius_late),
      .b  (chord_clamped_q),
      .y  (far_depth)
  );

  // Limits of the range test
  fp32_t angle_limit;
  fp32_t height_limit;

  slv_fp_add u_angle_limit (
      .clk(clk),
      .en (1'b1),
      .a  (half_angle_s1),
      .b  (NEAR_DISTANCE),
      .y  (angle_limit)
  );

  slv_fp_add u_height_limit (
      .clk(clk),
      .en (1'b1),
      .a  (half_height),
      .b  (NEAR_DISTANCE),
      .y  (height_limit)
  );

  // ---------------------------------------------------------------------------
  // Alignment and write
  // ---------------------------------------------------------------------------
  side_t side_late;
  fp32_t angle_limit_late;
  fp32_t height_limit_late;
  fp32_t half_width_late;
  fp32_t half_height_late;
  fp32_t far_depth_late;

  slv_delay #(
      .WIDTH    ($bits(side_t)),
      .LATENCY  (RESULT_LATENCY),
      .GATE_DATA(1'b0)
  ) u_side_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (side_s1),
      .out_valid(),
      .out_data (side_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (RESULT_LATENCY - FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_half_width_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (half_width),
      .out_valid(),
      .out_data (half_width_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (RESULT_LATENCY - HEIGHT_LATENCY),
      .GATE_DATA(1'b0)
  ) u_half_height_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (half_height),
      .out_valid(),
      .out_data (half_height_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (RESULT_LATENCY - DEPTH_LATENCY),
      .GATE_DATA(1'b0)
  ) u_far_depth_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (far_depth),
      .out_valid(),
      .out_data (far_depth_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (RESULT_LATENCY - FP_ADD_LATENCY),
      .GATE_DATA(1'b0)
  ) u_angle_limit_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (angle_limit),
      .out_valid(),
      .out_data (angle_limit_late)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (RESULT_LATENCY - HEIGHT_LIMIT_LATENCY),
      .GATE_DATA(1'b0)
  ) u_height_limit_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (height_limit),
      .out_valid(),
      .out_data (height_limit_late)
  );

  // Entries are rewritten every MAX_LAYERS cycles, so they need no reset
  always_ff @(posedge clk) begin
    if (side_late.cylinder) begin
      extent[side_late.index] <= '{
          half_x: half_width_late,
          half_y: half_height_late,
          far_z: far_depth_late
      };
    end else begin
      extent[side_late.index] <= '{
          half_x: side_late.quad_half_x,
          half_y: side_late.quad_half_y,
          far_z: FP32_ZERO
      };
    end
    limit[side_late.index] <= '{angle: angle_limit_late, height: height_limit_late};
  end

endmodule
