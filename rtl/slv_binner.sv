// =============================================================================
// slv_binner.sv : conservative cell binning of layers for one eye
// =============================================================================

module slv_binner
  import slv_pkg::*;
#(
    parameter int unsigned EYE = 0,
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned LANES_PER_EYE = 4,
    parameter int unsigned MAX_WIDTH = 1920
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  slv_cfg_t                      cdc_eye_active,
    input  logic                          frame_eye_frame_start,

    // Transforms of a slice are complete
    input  logic                          setup_binner_ready,
    input  logic [SLICE_W-1:0]            setup_binner_slice,
    input  logic                          setup_binner_bank,

    // Grid
    input  logic [SLICE_W:0]              grid_binner_rows_loaded,
    output logic                          binner_grid_read,
    output logic [SLICE_W-1:0]            binner_grid_slice,
    output logic [GRID_POINT_W-1:0]       binner_grid_point,
    input  slv_ray_t [1:0]                grid_binner_corner,

    // Transform table
    output logic                          binner_table_read,
    output logic                          binner_table_bank,
    output logic [LAYER_W-1:0]            binner_table_layer,
    input  slv_table_entry_t              table_binner_entry,

    // Cell lists to the ray generator: per bank the slice and the cells listed so far
    output logic [1:0]                    binner_raygen_bank_valid,
    output logic [1:0][SLICE_W-1:0]       binner_raygen_bank_slice,
    output logic [1:0][CELL_W:0]          binner_raygen_bank_listed,
    input  logic                          raygen_binner_release,
    input  logic                          raygen_binner_release_bank,
    input  logic                          raygen_binner_read,
    input  logic                          raygen_binner_bank,
    input  logic [CELL_W-1:0]             raygen_binner_cell,
    output slv_cell_list_t                binner_raygen_cell_list,

    // Layers dropped in one cell, beyond the fourth
    output logic [3:0]                    binner_event_drops
);

  assign binner_grid_read = 1'b0;
  assign binner_grid_slice = '0;
  assign binner_grid_point = '0;
  assign binner_table_read = 1'b0;
  assign binner_table_bank = 1'b0;
  assign binner_table_layer = '0;
  assign binner_raygen_bank_valid = '0;
  assign binner_raygen_bank_slice = '0;
  assign binner_raygen_bank_listed = '0;
  assign binner_raygen_cell_list = '0;
  assign binner_event_drops = '0;

endmodule
