// =============================================================================
// slv_binner_project.sv : eye-space point to the tangent plane
// =============================================================================

module slv_binner_project
  import slv_pkg::*;
  import slv_binner_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Element [2] is x, [1] is y and [0] is z
    input fp32_t [2:0] point,

    // (x, y) / -z, element [1] is x and [0] is y
    output fp32_t [1:0] tangent
);

  fp32_t       inverse_depth;
  fp32_t [1:0] point_xy_late;

  slv_fp_recip u_recip (
      .clk(clk),
      .en (1'b1),
      .a  ({!point[0][31], point[0][30:0]}),
      .y  (inverse_depth)
  );

  slv_delay #(
      .WIDTH    (64),
      .LATENCY  (FP_RECIP_LATENCY),
      .GATE_DATA(1'b0)
  ) u_point_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({point[2], point[1]}),
      .out_valid(),
      .out_data (point_xy_late)
  );

  for (genvar axis = 0; axis < 2; axis++) begin : g_axis
    slv_fp_mul u_mul (
        .clk(clk),
        .en (1'b1),
        .a  (point_xy_late[axis]),
        .b  (inverse_depth),
        .y  (tangent[axis])
    );
  end

endmodule
