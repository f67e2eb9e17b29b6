// =============================================================================
// slv_binner_clip.sv : where an edge crosses the near plane
// =============================================================================

module slv_binner_clip
  import slv_pkg::*;
  import slv_binner_pkg::*;
#(
    // Second is the edge's direction from first rather than its other end
    parameter bit ALONG = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Edge ends, element [2] is x, [1] is y and [0] is z
    input fp32_t [2:0] first,
    input fp32_t [2:0] second,

    // first + s (second - first) with s = (z1 + 2^-10) / (z1 - z2), element [1]
    // is x and [0] is y; meaningful only where the ends lie on either side.
    // Along an edge, first + s second with s = (z1 + 2^-10) / -z2.
    output fp32_t [1:0] crossing
);

  fp32_t       depth_step;
  fp32_t       depth_to_near;
  fp32_t [1:0] edge_step;
  fp32_t       inverse_step;
  fp32_t       fraction;
  fp32_t       near_depth_late;
  fp32_t [1:0] edge_step_late;
  fp32_t [1:0] base_late;
  fp32_t [2:0] start;

  // Adding zero leaves the direction exact
  assign start = ALONG ? {3{FP32_ZERO}} : first;

  slv_fp_add u_depth_step (
      .clk(clk),
      .en (1'b1),
      .a  (start[0]),
      .b  (negate(second[0])),
      .y  (depth_step)
  );

  slv_fp_add u_depth_near (
      .clk(clk),
      .en (1'b1),
      .a  (first[0]),
      .b  (NEAR_DISTANCE),
      .y  (depth_to_near)
  );

  for (genvar axis = 0; axis < 2; axis++) begin : g_edge_step
    slv_fp_add u_step (
        .clk(clk),
        .en (1'b1),
        .a  (second[axis+1]),
        .b  (negate(start[axis+1])),
        .y  (edge_step[axis])
    );
  end

  slv_fp_recip u_step_recip (
      .clk(clk),
      .en (1'b1),
      .a  (depth_step),
      .y  (inverse_step)
  );

  slv_delay #(
      .WIDTH    (32),
      .LATENCY  (FP_RECIP_LATENCY),
      .GATE_DATA(1'b0)
  ) u_near_depth_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (depth_to_near),
      .out_valid(),
      .out_data (near_depth_late)
  );

  slv_fp_mul u_fraction (
      .clk(clk),
      .en (1'b1),
      .a  (near_depth_late),
      .b  (inverse_step),
      .y  (fraction)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (FP_RECIP_LATENCY + FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_edge_step_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (edge_step),
      .out_valid(),
      .out_data (edge_step_late)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (FP_ADD_LATENCY + FP_RECIP_LATENCY + FP_MUL_LATENCY),
      .GATE_DATA(1'b0)
  ) u_base_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({first[2], first[1]}),
      .out_valid(),
      .out_data (base_late)
  );

  for (genvar axis = 0; axis < 2; axis++) begin : g_crossing
    slv_fp_fma u_point (
        .clk(clk),
        .en (1'b1),
        .a  (fraction),
        .b  (edge_step_late[axis]),
        .c  (base_late[axis]),
        .y  (crossing[axis])
    );
  end

endmodule
