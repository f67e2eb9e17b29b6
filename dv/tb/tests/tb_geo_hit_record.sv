// =============================================================================
// tb_geo_hit_record.sv : lane samples recorded by pixel and layer
// =============================================================================

module tb_geo_hit_record
  import slv_pkg::*;
  import slv_tb_sb_pkg::*;
#(
    parameter int EYE = 0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           valid,
    input slv_pixel_tag_t tag,
    input slv_sample_t    sample
);

  always @(posedge clk) begin
    if (rst_n && valid === 1'b1 && sample.hit === 1'b1 && !sb.core_in_reset)
      tb_geo_hits_pkg::record(EYE, int'(tag.row), int'(tag.col), sample);
  end

endmodule
