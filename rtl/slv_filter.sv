// =============================================================================
// slv_filter.sv : texel decode and bilinear filter of one lane
// =============================================================================

module slv_filter
  import slv_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            fetch_filter_valid,
    input  slv_pixel_tag_t  fetch_filter_tag,
    input  slv_footprint_t  fetch_filter_footprint,
    output logic            filter_blend_valid,
    output slv_pixel_tag_t  filter_blend_tag,
    output slv_color_t      filter_blend_color
);

  assign filter_blend_valid = 1'b0;
  assign filter_blend_tag = '0;
  assign filter_blend_color = '0;

endmodule
