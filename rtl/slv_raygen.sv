// =============================================================================
// slv_raygen.sv : pixel rays by bilinear grid interpolation, quad traversal
// =============================================================================

module slv_raygen
  import slv_pkg::*;
#(
    parameter int unsigned EYE = 0,
    parameter int unsigned LANES_PER_EYE = 4,
    parameter int unsigned MAX_WIDTH = 1920
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  slv_global_cfg_t                     cdc_eye_global,
    input  logic                                frame_eye_frame_start,
    input  logic                                frame_eye_frame_parity,
    input  logic                                frame_eye_abandon,

    // Cell lists
    input  logic [1:0]                          binner_raygen_bank_valid,
    input  logic [1:0][SLICE_W-1:0]             binner_raygen_bank_slice,
    input  logic [1:0][CELL_W:0]                binner_raygen_bank_listed,
    output logic                                raygen_binner_release,
    output logic                                raygen_binner_release_bank,
    output logic                                raygen_binner_read,
    output logic                                raygen_binner_bank,
    output logic [CELL_W-1:0]                   raygen_binner_cell,
    input  slv_cell_list_t                      binner_raygen_cell_list,

    // Grid
    input  logic [SLICE_W:0]                    grid_raygen_rows_loaded,
    output logic                                raygen_grid_read,
    output logic [SLICE_W-1:0]                  raygen_grid_slice,
    output logic [GRID_POINT_W-1:0]             raygen_grid_point,
    input  slv_ray_t [1:0]                      grid_raygen_corner,

    // Credits for the texel fetch skid buffer, pixels returned this cycle
    input  logic [2:0]                          fetch_raygen_credit,

    // Next slot of the stream, for the row pair skip
    input  slv_slot_t                           out_raygen_slot,

    // Pixels to the lanes
    output logic                                raygen_lane_valid,
    output slv_pixel_tag_t                      raygen_lane_tag,
    output slv_ray_t                            raygen_lane_ray,
    output slv_lane_job_t [LANES_PER_EYE-1:0]   raygen_lane_job,

    // Progress
    output logic                                raygen_eye_slice_done,
    output logic                                raygen_eye_frame_done
);

  assign raygen_binner_release = 1'b0;
  assign raygen_binner_release_bank = 1'b0;
  assign raygen_binner_read = 1'b0;
  assign raygen_binner_bank = 1'b0;
  assign raygen_binner_cell = '0;
  assign raygen_grid_read = 1'b0;
  assign raygen_grid_slice = '0;
  assign raygen_grid_point = '0;
  assign raygen_lane_valid = 1'b0;
  assign raygen_lane_tag = '0;
  assign raygen_lane_ray = '0;
  assign raygen_lane_job = '0;
  assign raygen_eye_slice_done = 1'b0;
  assign raygen_eye_frame_done = 1'b0;

endmodule
