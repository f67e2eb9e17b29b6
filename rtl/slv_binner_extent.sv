// =============================================================================
// slv_binner_extent.sv : box extents of every layer, refreshed in turn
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

    output extent_t [MAX_LAYERS-1:0] extent
);

  localparam int unsigned INDEX_W = $clog2(MAX_LAYERS);
  localparam int unsigned HEIGHT_LATENCY = FP_RECIP_LATENCY + FP_MUL_LATENCY;
  localparam int unsigned DEPTH_LATENCY = FP_FMA_LATENCY + FP_MUL_LATENCY;
  localparam int unsigned RESULT_LATENCY = EXTENT_LATENCY - 2;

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
  // Layer in turn
  // ---------------------------------------------------------------------------
  logic  [INDEX_W-1:0] index_q;
  logic  [INDEX_W-1:0] index_s0;
  logic                cylinder;
  fp32_t               size_a;
  fp32_t               size_b;
  fp32_t               aspect;
  fp32_t               half_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (index_q == INDEX_W'(MAX_LAYERS - 1)) begin
      index_q <= '0;
    end else begin
      index_q <= index_q + INDEX_W'(1);
    end
  end

  // The selected layer is registered first, for timing
  always_ff @(posedge clk) begin
    index_s0 <= index_q;
    cylinder <= layer_cylinder[index_q];
    size_a   <= layer_size_a[index_q];
    size_b   <= layer_size_b[index_q];
    aspect   <= layer_size_c[index_q];
  end

  assign half_angle = halve(size_b);

  // ---------------------------------------------------------------------------
  // Cylinder: r min(a, 1), r a / aspect and r min(a^2 / 2 - 1, 1), a the half angle
  // ---------------------------------------------------------------------------
  fp32_t inverse_aspect;
  fp32_t radius_angle;
  fp32_t radius_angle_late;
  fp32_t half_height;
  fp32_t half_width;
  fp32_t chord_cosine;
  fp32_t radius_late;
  fp32_t far_depth;

  slv_fp_recip u_inverse_aspect (
      .clk(clk),
      .en (1'b1),
      .a  (aspect),
      .y  (inverse_aspect)
  );

  slv_fp_mul u_radius_angle (
      .clk(clk),
      .en (1'b1),
      .a  (size_a),
      .b  (half_angle),
      .y  (radius_angle)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(FP_RECIP_LATENCY - FP_MUL_LATENCY)
  ) u_radius_angle_delay (
      .clk     (clk),
      .in_data (radius_angle),
      .out_data(radius_angle_late)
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
      .a  (size_a),
      .b  (clamp_one(half_angle)),
      .y  (half_width)
  );

  // 1 - a^2 / 2 bounds the cosine from below, so its negative bounds the chord
  slv_fp_fma u_chord (
      .clk(clk),
      .en (1'b1),
      .a  (half_angle),
      .b  (halve(half_angle)),
      .c  (FP32_MINUS_ONE),
      .y  (chord_cosine)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(FP_FMA_LATENCY)
  ) u_radius_delay (
      .clk     (clk),
      .in_data (size_a),
      .out_data(radius_late)
  );

  slv_fp_mul u_far_depth (
      .clk(clk),
      .en (1'b1),
      .a  (radius_late),
      .b  (clamp_one(chord_cosine)),
      .y  (far_depth)
  );

  // ---------------------------------------------------------------------------
  // Alignment and write
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic               cylinder;
    fp32_t              quad_half_x;
    fp32_t              quad_half_y;
  } side_t;

  side_t side_late;
  fp32_t half_width_late;
  fp32_t half_height_late;
  fp32_t far_depth_late;

  slv_binner_align #(
      .WIDTH  ($bits(side_t)),
      .LATENCY(RESULT_LATENCY)
  ) u_side_delay (
      .clk     (clk),
      .in_data ({index_s0, cylinder, halve(size_a), halve(size_b)}),
      .out_data(side_late)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(RESULT_LATENCY - FP_MUL_LATENCY)
  ) u_half_width_delay (
      .clk     (clk),
      .in_data (half_width),
      .out_data(half_width_late)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(RESULT_LATENCY - HEIGHT_LATENCY)
  ) u_half_height_delay (
      .clk     (clk),
      .in_data (half_height),
      .out_data(half_height_late)
  );

  slv_binner_align #(
      .WIDTH  (32),
      .LATENCY(RESULT_LATENCY - DEPTH_LATENCY)
  ) u_far_depth_delay (
      .clk     (clk),
      .in_data (far_depth),
      .out_data(far_depth_late)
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
  end

endmodule
