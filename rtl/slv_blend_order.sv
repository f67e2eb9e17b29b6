// =============================================================================
// slv_blend_order.sv : lane samples sorted back to front by rank
// =============================================================================

module slv_blend_order
  import slv_pkg::*;
(
    input  slv_color_t [LANE_LIMIT-1:0] blend_order_color,
    output slv_color_t [LANE_LIMIT-1:0] order_blend_color
);

  localparam int unsigned POSITION_W = $clog2(LANE_LIMIT);

  // Equal ranks keep lane order, so the positions always form a permutation
  logic [LANE_LIMIT-1:0][POSITION_W-1:0] position;

  always_comb begin
    for (int lane = 0; lane < LANE_LIMIT; lane++) begin
      position[lane] = '0;
      for (int other = 0; other < LANE_LIMIT; other++) begin
        if ((blend_order_color[other].rank < blend_order_color[lane].rank)
            || ((blend_order_color[other].rank == blend_order_color[lane].rank) && (other < lane)))
        begin
          position[lane] = position[lane] + POSITION_W'(1);
        end
      end
    end
  end

  always_comb begin
    order_blend_color = '0;
    for (int slot = 0; slot < LANE_LIMIT; slot++) begin
      for (int lane = 0; lane < LANE_LIMIT; lane++) begin
        if (position[lane] == POSITION_W'(slot)) begin
          order_blend_color[slot] = blend_order_color[lane];
        end
      end
    end
  end

endmodule
