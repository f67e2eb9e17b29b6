// =============================================================================
// slv_binner_cylinder_check.sv : range test assertions
// =============================================================================

module slv_binner_cylinder_check
  import slv_pkg::*;
#(
    parameter int unsigned SLOT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               frame_start,
    input logic               slice_start,
    input logic               terms_valid,
    input logic               terms_epoch,
    input logic [ SLOT_W-1:0] terms_slot,
    input logic [LAYER_W-1:0] terms_layer
);

  // ---------------------------------------------------------------------------
  // Left plane from the grid point just before
  // ---------------------------------------------------------------------------
  // A layer's tangent plane is kept for the next grid point of the same
  // slice, so that layer's terms must arrive for every point in turn
  logic [LAYER_LIMIT-1:0]             seen_q;
  logic [LAYER_LIMIT-1:0]             seen_epoch_q;
  logic [LAYER_LIMIT-1:0][SLOT_W-1:0] seen_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (frame_start || slice_start) begin
      seen_q <= '0;
    end else if (terms_valid) begin
      seen_q[terms_layer] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (terms_valid) begin
      seen_epoch_q[terms_layer] <= terms_epoch;
      seen_slot_q[terms_layer]  <= terms_slot;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || frame_start || slice_start)
    terms_valid && seen_q[terms_layer] && (seen_epoch_q[terms_layer] == terms_epoch) |->
      (terms_slot == seen_slot_q[terms_layer] + SLOT_W'(1)))
  else $error("%m: layer %0d reached the tangent plane test out of grid point order", terms_layer);

endmodule

bind slv_binner_cylinder slv_binner_cylinder_check #(
    .SLOT_W(RING_W)
) u_cylinder_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_start(frame_start),
    .slice_start(slice_start),
    .terms_valid(terms_valid),
    .terms_epoch(terms_tag.epoch),
    .terms_slot (terms_tag.slot),
    .terms_layer(terms_tag.layer)
);
