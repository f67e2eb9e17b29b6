// =============================================================================
// slv_blend.sv : back-to-front over and dither of one eye
// =============================================================================

module slv_blend
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [PIXEL_W-1:0]               cdc_eye_background,
    input  logic                             filter_blend_valid,
    input  slv_pixel_tag_t                   filter_blend_tag,
    input  slv_color_t [LANES_PER_EYE-1:0]   filter_blend_color,
    output logic                             blend_out_valid,
    output slv_pixel_tag_t                   blend_out_tag,
    output logic [PIXEL_W-1:0]               blend_out_pixel
);

  assign blend_out_valid = 1'b0;
  assign blend_out_tag = '0;
  assign blend_out_pixel = '0;

endmodule
