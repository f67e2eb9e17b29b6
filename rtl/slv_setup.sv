// =============================================================================
// slv_setup.sv : slice setup on one pipelined FP32 multiply-add
// =============================================================================

module slv_setup
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  slv_cfg_t                 cdc_setup_active,

    // Frame control
    input  logic                     frame_setup_frame_start,
    output logic                     setup_frame_frame_done,
    input  logic                     frame_setup_slice_start,
    input  logic [SLICE_W-1:0]       frame_setup_slice_index,
    input  logic                     frame_setup_slice_bank,
    input  slv_pose_t                frame_setup_slice_pose,
    output logic                     setup_frame_slice_done,

    // Transform table writes, both eyes
    output logic                     setup_table_write,
    output logic                     setup_table_eye,
    output logic                     setup_table_bank,
    output logic [LAYER_W-1:0]       setup_table_layer,
    output logic [TABLE_WORD_W-1:0]  setup_table_word,
    output fp32_t                    setup_table_data,

    // Transforms of one eye complete for a slice
    output logic [EYES-1:0]          setup_eye_ready,
    output logic [SLICE_W-1:0]       setup_eye_slice,
    output logic                     setup_eye_bank
);

  assign setup_frame_frame_done = 1'b0;
  assign setup_frame_slice_done = 1'b0;
  assign setup_table_write = 1'b0;
  assign setup_table_eye = 1'b0;
  assign setup_table_bank = 1'b0;
  assign setup_table_layer = '0;
  assign setup_table_word = '0;
  assign setup_table_data = '0;
  assign setup_eye_ready = '0;
  assign setup_eye_slice = '0;
  assign setup_eye_bank = 1'b0;

endmodule
