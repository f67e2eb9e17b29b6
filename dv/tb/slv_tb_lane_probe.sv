// =============================================================================
// slv_tb_lane_probe.sv : lane sample probe against the reference model
// =============================================================================

module slv_tb_lane_probe
  import slv_pkg::*;
  import slv_tb_sb_pkg::*;
#(
    parameter int EYE  = 0,
    parameter int LANE = 0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           valid,
    input slv_pixel_tag_t tag,
    input slv_sample_t    sample
);

  longint samples = 0;

  always @(posedge clk) begin
    if (rst_n && valid === 1'b1) begin
      samples++;
      sb.lane_sample(EYE, LANE, int'(tag.row), int'(tag.col), sample);
    end
  end

endmodule
