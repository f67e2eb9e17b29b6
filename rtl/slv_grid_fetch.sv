// =============================================================================
// slv_grid_fetch.sv : distortion grid rows, a ring of three per eye
// =============================================================================

module slv_grid_fetch
  import slv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1920
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  slv_global_cfg_t                     cdc_grid_global,
    input  logic                                frame_grid_frame_start,
    input  logic [EYES-1:0]                     eye_grid_slice_done,

    // Line reads
    output logic                                grid_axi_req_valid,
    input  logic                                axi_grid_req_ready,
    output slv_read_req_t                       grid_axi_req,
    input  logic                                axi_grid_beat_valid,
    input  slv_read_beat_t                      axi_grid_beat,

    // Rows of the current frame present in each eye's ring
    output logic [EYES-1:0][SLICE_W:0]          grid_eye_rows_loaded,

    // Ray generator reads: grid rows k and k + 1 at one point, next cycle
    input  logic [EYES-1:0]                     raygen_grid_read,
    input  logic [EYES-1:0][SLICE_W-1:0]        raygen_grid_slice,
    input  logic [EYES-1:0][GRID_POINT_W-1:0]   raygen_grid_point,
    output slv_ray_t [EYES-1:0][1:0]            grid_raygen_corner,

    // Binner reads, same form
    input  logic [EYES-1:0]                     binner_grid_read,
    input  logic [EYES-1:0][SLICE_W-1:0]        binner_grid_slice,
    input  logic [EYES-1:0][GRID_POINT_W-1:0]   binner_grid_point,
    output slv_ray_t [EYES-1:0][1:0]            grid_binner_corner,

    output logic                                grid_event_axi_error
);

  assign grid_axi_req_valid = 1'b0;
  assign grid_axi_req = '0;
  assign grid_eye_rows_loaded = '0;
  assign grid_raygen_corner = '0;
  assign grid_binner_corner = '0;
  assign grid_event_axi_error = 1'b0;

endmodule
