// =============================================================================
// slv_binner_plane.sv : corner rays against a tangent plane's height
// =============================================================================

module slv_binner_plane
  import slv_pkg::*;
  import slv_binner_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Height limits of every layer
    input limit_t [LAYER_LIMIT-1:0] layer_limit,

    // Terms of a grid point's upper and lower rays, one layer per clock
    input logic                       in_valid,
    input logic         [LAYER_W-1:0] in_layer,
    input plane_terms_t [        1:0] in_terms,

    // Flags, ARC_LATENCY - ARC_TERMS_LATENCY cycles after the terms
    output point_plane_t out_flags
);

  localparam int unsigned OUT_DELAY = ARC_LATENCY - ARC_TERMS_LATENCY - PLANE_LATENCY;

  // Evaluation order: own plane for the lower row, left plane for each row
  localparam int unsigned OWN_LOWER = 0;
  localparam int unsigned LEFT_UPPER = 1;
  localparam int unsigned LEFT_LOWER = 2;
  localparam int unsigned EVALUATIONS = 3;

  typedef struct packed {
    fp32_t x;
    fp32_t z;
  } point_t;

  // ---------------------------------------------------------------------------
  // Upper hit of the previous grid point, by layer
  // ---------------------------------------------------------------------------
  // The entry is read before this point's hit replaces it. The first point
  // of a slice reads a stale entry, and its left flags are never used.
  point_t       [LAYER_LIMIT-1:0] reference_q;
  point_t                         left_reference_s0;
  point_t                         own_reference_s0;
  plane_terms_t [            1:0] terms_s0;
  fp32_t                          height_s0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      reference_q[in_layer] <= '{x: in_terms[0].hit_x, z: in_terms[0].hit_z};
    end
    left_reference_s0 <= reference_q[in_layer];
    own_reference_s0  <= '{x: in_terms[0].hit_x, z: in_terms[0].hit_z};
    terms_s0          <= in_terms;
    height_s0         <= layer_limit[in_layer].height;
  end

  // ---------------------------------------------------------------------------
  // n = P . d, z = r^2 d_y + P . (e_y d - d_y e) and H n
  // ---------------------------------------------------------------------------
  // The ray meets the plane at height z / n, so the comparisons need no divide
  point_t       [EVALUATIONS-1:0] reference;
  plane_terms_t [EVALUATIONS-1:0] row;
  fp32_t                          height_late;
  plane_flags_t [EVALUATIONS-1:0] flags;

  assign reference[OWN_LOWER]  = own_reference_s0;
  assign reference[LEFT_UPPER] = left_reference_s0;
  assign reference[LEFT_LOWER] = left_reference_s0;
  assign row[OWN_LOWER]        = terms_s0[1];
  assign row[LEFT_UPPER]       = terms_s0[0];
  assign row[LEFT_LOWER]       = terms_s0[1];

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (FP_MUL_LATENCY + FP_FMA_LATENCY),
      .GATE_DATA(1'b0)
  ) u_height_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (height_s0),
      .out_valid(),
      .out_data (height_late)
  );

  for (genvar index = 0; index < EVALUATIONS; index++) begin : g_evaluation
    fp32_t normal_partial;
    fp32_t normal;
    fp32_t normal_late;
    fp32_t [1:0] late_operands;
    fp32_t rise_partial;
    fp32_t crossing;
    fp32_t crossing_late;
    fp32_t limit;
    fp32_t limit_late;

    slv_fp_mul u_normal_partial (
        .clk(clk),
        .en (1'b1),
        .a  (reference[index].z),
        .b  (row[index].direction_z),
        .y  (normal_partial)
    );

    slv_delay #(
        .WIDTH    (64),
        .LATENCY  (FP_MUL_LATENCY),
        .GATE_DATA(1'b0)
    ) u_normal_operands (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b1),
        .in_data  ({reference[index].x, row[index].direction_x}),
        .out_valid(),
        .out_data (late_operands)
    );

    slv_fp_fma u_normal (
        .clk(clk),
        .en (1'b1),
        .a  (late_operands[1]),
        .b  (late_operands[0]),
        .c  (normal_partial),
        .y  (normal)
    );

    slv_fp_mul u_limit (
        .clk(clk),
        .en (1'b1),
        .a  (height_late),
        .b  (normal),
        .y  (limit)
    );

    slv_delay #(
        .WIDTH    (32),
        .LATENCY  (PLANE_PRODUCT_LATENCY - 2 * FP_MUL_LATENCY - FP_FMA_LATENCY),
        .GATE_DATA(1'b0)
    ) u_limit_delay (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b1),
        .in_data  (limit),
        .out_valid(),
        .out_data (limit_late)
    );

    slv_delay #(
        .WIDTH    (32),
        .LATENCY  (PLANE_PRODUCT_LATENCY - FP_MUL_LATENCY - FP_FMA_LATENCY),
        .GATE_DATA(1'b0)
    ) u_normal_delay (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b1),
        .in_data  (normal),
        .out_valid(),
        .out_data (normal_late)
    );

    fp32_t [1:0] crossing_operands;

    slv_fp_fma u_rise_partial (
        .clk(clk),
        .en (1'b1),
        .a  (reference[index].z),
        .b  (row[index].moment_z),
        .c  (row[index].rise),
        .y  (rise_partial)
    );

    slv_delay #(
        .WIDTH    (64),
        .LATENCY  (FP_FMA_LATENCY),
        .GATE_DATA(1'b0)
    ) u_crossing_operands (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b1),
        .in_data  ({reference[index].x, row[index].moment_x}),
        .out_valid(),
        .out_data (crossing_operands)
    );

    slv_fp_fma u_crossing (
        .clk(clk),
        .en (1'b1),
        .a  (crossing_operands[1]),
        .b  (crossing_operands[0]),
        .c  (rise_partial),
        .y  (crossing)
    );

    slv_delay #(
        .WIDTH    (32),
        .LATENCY  (PLANE_PRODUCT_LATENCY - 2 * FP_FMA_LATENCY),
        .GATE_DATA(1'b0)
    ) u_crossing_delay (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b1),
        .in_data  (crossing),
        .out_valid(),
        .out_data (crossing_late)
    );

    // A ray along the plane or away from it gives no bound
    assign flags[index].edge_on = !greater(normal_late, FP32_ZERO);
    assign flags[index].above   = greater(crossing_late, limit_late);
    assign flags[index].below   = greater(negate(limit_late), crossing_late);
  end

  // ---------------------------------------------------------------------------
  // Flags, aligned with the angle
  // ---------------------------------------------------------------------------
  point_plane_t flags_q;

  always_ff @(posedge clk) begin
    flags_q <= '{
        own_lower: flags[OWN_LOWER],
        left_upper: flags[LEFT_UPPER],
        left_lower: flags[LEFT_LOWER]
    };
  end

  slv_delay #(
      .WIDTH    ($bits(point_plane_t)),
      .LATENCY  (OUT_DELAY),
      .GATE_DATA(1'b0)
  ) u_flags_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (flags_q),
      .out_valid(),
      .out_data (out_flags)
  );

endmodule
