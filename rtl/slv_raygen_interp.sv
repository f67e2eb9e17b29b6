// =============================================================================
// slv_raygen_interp.sv : bilinear ray interpolation inside one cell
// =============================================================================

module slv_raygen_interp
  import slv_pkg::*;
#(
    parameter int unsigned LOCAL_W = $clog2(CELL_SIZE)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic     [LOCAL_W-1:0] in_x,
    input  logic     [LOCAL_W-1:0] in_y,
    // Corners (i, j), (i + 1, j), (i, j + 1), (i + 1, j + 1)
    input  slv_ray_t [        3:0] in_corner,
    output slv_ray_t               out_ray
);

  // Weights are (2 x + 1) / 64 and (63 - 2 x) / 64 in each axis, so every
  // product is an integer over 4096 and converts to FP32 exactly.
  localparam int unsigned FACTOR_W = LOCAL_W + 1;
  localparam int unsigned PRODUCT_W = 2 * FACTOR_W;
  localparam int unsigned PRODUCT_POINT = 2 * FACTOR_W;
  localparam int unsigned MSB_W = $clog2(PRODUCT_W);
  localparam logic [FACTOR_W-1:0] FACTOR_TOP = {FACTOR_W{1'b1}};

  typedef logic [PRODUCT_W-1:0] product_t;

  // Corner order matches the weights: [0] (i, j), [1] (i + 1, j), [2] (i, j + 1), [3] (i + 1, j + 1)
  function automatic fp32_t product_to_fp(product_t value);
    fp32_t             result;
    logic  [MSB_W-1:0] msb;
    logic  [     22:0] fraction;
    msb = '0;
    for (int bit_index = 0; bit_index < PRODUCT_W; bit_index++) begin
      if (value[bit_index]) msb = MSB_W'(bit_index);
    end
    fraction = 23'({value, 23'b0} >> msb);
    result   = {1'b0, 8'(127 - PRODUCT_POINT) + 8'(msb), fraction};
    return (value == '0) ? FP32_ZERO : result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: integer weights
  // ---------------------------------------------------------------------------
  logic                    valid_s1;
  product_t [         3:0] product_s1;
  slv_ray_t [         3:0] corner_s1;
  logic     [FACTOR_W-1:0] x_low;
  logic     [FACTOR_W-1:0] x_high;
  logic     [FACTOR_W-1:0] y_low;
  logic     [FACTOR_W-1:0] y_high;

  assign x_high = {in_x, 1'b1};
  assign x_low  = FACTOR_TOP - {in_x, 1'b0};
  assign y_high = {in_y, 1'b1};
  assign y_low  = FACTOR_TOP - {in_y, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_s1[0] <= x_low * y_low;
      product_s1[1] <= x_high * y_low;
      product_s1[2] <= x_low * y_high;
      product_s1[3] <= x_high * y_high;
      corner_s1     <= in_corner;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: weights to FP32
  // ---------------------------------------------------------------------------
  fp32_t [3:0]    weight_s2;
  slv_ray_t [3:0] corner_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int corner = 0; corner < 4; corner++) begin
        weight_s2[corner] <= product_to_fp(product_s1[corner]);
      end
      corner_s2 <= corner_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: far-corner products, near corners wait beside them
  // ---------------------------------------------------------------------------
  logic     [FP_MUL_LATENCY-1:0]      wait_valid_q;
  logic                               valid_s2;
  fp32_t    [FP_MUL_LATENCY-1:0][1:0] wait_weight_q;
  slv_ray_t [FP_MUL_LATENCY-1:0][1:0] wait_corner_q;
  slv_ray_t [               1:0]      product_s3;
  slv_ray_t [               1:0]      sum_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      wait_valid_q <= '0;
    end else begin
      valid_s2     <= valid_s1;
      wait_valid_q <= {wait_valid_q[FP_MUL_LATENCY-2:0], valid_s2};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      wait_weight_q[0] <= {weight_s2[2], weight_s2[0]};
      wait_corner_q[0] <= {corner_s2[2], corner_s2[0]};
    end
    for (int stage = 1; stage < FP_MUL_LATENCY; stage++) begin
      if (wait_valid_q[stage-1]) begin
        wait_weight_q[stage] <= wait_weight_q[stage-1];
        wait_corner_q[stage] <= wait_corner_q[stage-1];
      end
    end
  end

  for (genvar pair = 0; pair < 2; pair++) begin : g_far
    slv_fp_mul u_mul_x (
        .clk(clk),
        .en (1'b1),
        .a  (weight_s2[2*pair+1]),
        .b  (corner_s2[2*pair+1].x),
        .y  (product_s3[pair].x)
    );

    slv_fp_mul u_mul_y (
        .clk(clk),
        .en (1'b1),
        .a  (weight_s2[2*pair+1]),
        .b  (corner_s2[2*pair+1].y),
        .y  (product_s3[pair].y)
    );

    // Stage 4: near corner folded in by a fused multiply-add
    slv_fp_fma u_fma_x (
        .clk(clk),
        .en (1'b1),
        .a  (wait_weight_q[FP_MUL_LATENCY-1][pair]),
        .b  (wait_corner_q[FP_MUL_LATENCY-1][pair].x),
        .c  (product_s3[pair].x),
        .y  (sum_s4[pair].x)
    );

    slv_fp_fma u_fma_y (
        .clk(clk),
        .en (1'b1),
        .a  (wait_weight_q[FP_MUL_LATENCY-1][pair]),
        .b  (wait_corner_q[FP_MUL_LATENCY-1][pair].y),
        .c  (product_s3[pair].y),
        .y  (sum_s4[pair].y)
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 5: top row plus bottom row
  // ---------------------------------------------------------------------------
  slv_fp_add u_add_x (
      .clk(clk),
      .en (1'b1),
      .a  (sum_s4[0].x),
      .b  (sum_s4[1].x),
      .y  (out_ray.x)
  );

  slv_fp_add u_add_y (
      .clk(clk),
      .en (1'b1),
      .a  (sum_s4[0].y),
      .b  (sum_s4[1].y),
      .y  (out_ray.y)
  );

endmodule
