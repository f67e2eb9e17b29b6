// =============================================================================
// slv_texel_fetch.sv : tag pipeline, cache slices and latency FIFO of one eye
// =============================================================================

module slv_texel_fetch
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4,
    parameter int unsigned CACHE_KIB = 32
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 frame_fetch_invalidate,

    // Samples from the lanes
    input  logic                                 lane_fetch_valid,
    input  slv_pixel_tag_t                       lane_fetch_tag,
    input  slv_sample_t [LANES_PER_EYE-1:0]      lane_fetch_sample,
    output logic [2:0]                           fetch_raygen_credit,

    // Line reads, one requester per lane
    output logic [LANES_PER_EYE-1:0]             fetch_axi_req_valid,
    input  logic [LANES_PER_EYE-1:0]             axi_fetch_req_ready,
    output slv_read_req_t [LANES_PER_EYE-1:0]    fetch_axi_req,
    input  logic [LANES_PER_EYE-1:0]             axi_fetch_beat_valid,
    input  slv_read_beat_t                       axi_fetch_beat,

    // Pixel buffer space for the pixel at the FIFO head
    output logic                                 fetch_out_head_valid,
    output slv_pixel_tag_t                       fetch_out_head_tag,
    input  logic                                 out_fetch_ready,

    // Footprints to the filters
    output logic                                 fetch_filter_valid,
    output slv_pixel_tag_t                       fetch_filter_tag,
    output slv_footprint_t [LANES_PER_EYE-1:0]   fetch_filter_footprint
);

  assign fetch_raygen_credit = '0;
  assign fetch_axi_req_valid = '0;
  assign fetch_axi_req = '0;
  assign fetch_out_head_valid = 1'b0;
  assign fetch_out_head_tag = '0;
  assign fetch_filter_valid = 1'b0;
  assign fetch_filter_tag = '0;
  assign fetch_filter_footprint = '0;

endmodule
