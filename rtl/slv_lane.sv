// =============================================================================
// slv_lane.sv : ray-layer intersection, level selection, texel address
// =============================================================================

module slv_lane
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  slv_cfg_t            cdc_eye_active,
    input  slv_level_table_t    cdc_eye_levels,

    // Transform table, entry valid on the next cycle
    output logic                lane_table_read,
    output logic                lane_table_bank,
    output logic [LAYER_W-1:0]  lane_table_layer,
    input  slv_table_entry_t    table_lane_entry,

    // Pixels from the ray generator
    input  logic                raygen_lane_valid,
    input  slv_pixel_tag_t      raygen_lane_tag,
    input  slv_ray_t            raygen_lane_ray,
    input  slv_lane_job_t       raygen_lane_job,

    // Samples to the texel fetch, a fixed latency later
    output logic                lane_fetch_valid,
    output slv_pixel_tag_t      lane_fetch_tag,
    output slv_sample_t         lane_fetch_sample
);

  assign lane_table_read = 1'b0;
  assign lane_table_bank = 1'b0;
  assign lane_table_layer = '0;
  assign lane_fetch_valid = 1'b0;
  assign lane_fetch_tag = '0;
  assign lane_fetch_sample = '0;

endmodule
