// =============================================================================
// slv_stream_out.sv : pixel buffer and slot-locked AXI4-Stream output
// =============================================================================

module slv_stream_out
  import slv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1920
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  slv_global_cfg_t        cdc_eye_global,
    input  logic                   frame_eye_running,
    input  logic                   disp_line_start,
    input  logic [COORD_W-1:0]     disp_line_index,

    // Pixels from the blend
    input  logic                   blend_out_valid,
    input  slv_pixel_tag_t         blend_out_tag,
    input  logic [PIXEL_W-1:0]     blend_out_pixel,

    // Buffer space for the texel fetch head
    input  logic                   fetch_out_head_valid,
    input  slv_pixel_tag_t         fetch_out_head_tag,
    output logic                   out_fetch_ready,

    // Next slot, for the ray generator's row pair skip
    output slv_slot_t              out_raygen_slot,

    // AXI4-Stream
    output logic [TDATA_W-1:0]     axis_tdata,
    output logic                   axis_tvalid,
    input  logic                   axis_tready,
    output logic                   axis_tuser,
    output logic                   axis_tlast,

    output logic                   out_event_underflow
);

  assign out_fetch_ready = 1'b0;
  assign out_raygen_slot = '0;
  assign axis_tdata = '0;
  assign axis_tvalid = 1'b0;
  assign axis_tuser = 1'b0;
  assign axis_tlast = 1'b0;
  assign out_event_underflow = 1'b0;

endmodule
