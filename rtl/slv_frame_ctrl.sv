// =============================================================================
// slv_frame_ctrl.sv : line tracking, take point, slices and pose window
// =============================================================================

module slv_frame_ctrl
  import slv_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,

    // Configuration
    input  logic                 cdc_frame_enable,
    output logic                 frame_cdc_take_req,
    input  logic                 cdc_frame_take_done,
    input  logic                 cdc_frame_take_valid,
    output logic                 frame_cdc_running,
    input  slv_global_cfg_t      cdc_frame_global,

    // Display timing
    input  logic                 disp_line_start,
    input  logic [COORD_W-1:0]   disp_line_index,

    // Pose port
    input  logic                 pose_valid,
    output logic                 pose_ready,
    input  slv_pose_t            pose_data,

    // Slice setup
    output logic                 frame_setup_frame_start,
    input  logic                 setup_frame_frame_done,
    output logic                 frame_setup_slice_start,
    output logic [SLICE_W-1:0]   frame_setup_slice_index,
    output logic                 frame_setup_slice_bank,
    output slv_pose_t            frame_setup_slice_pose,
    input  logic                 setup_frame_slice_done,

    // Grid fetch
    output logic                 frame_grid_frame_start,

    // Eye pipelines
    output logic                 frame_eye_running,
    output logic                 frame_eye_frame_start,
    output logic                 frame_eye_frame_parity,
    output logic                 frame_eye_abandon,
    input  logic [EYES-1:0]      eye_frame_slice_done,
    input  logic [EYES-1:0]      eye_frame_frame_done,

    // Events
    output logic                 frame_event_frame,
    output logic                 frame_event_late_pose,
    output logic                 frame_event_late_slice,
    output logic                 frame_event_timing_error
);

  assign frame_cdc_take_req = 1'b0;
  assign frame_cdc_running = 1'b0;
  assign pose_ready = 1'b0;
  assign frame_setup_frame_start = 1'b0;
  assign frame_setup_slice_start = 1'b0;
  assign frame_setup_slice_index = '0;
  assign frame_setup_slice_bank = 1'b0;
  assign frame_setup_slice_pose = '0;
  assign frame_grid_frame_start = 1'b0;
  assign frame_eye_running = 1'b0;
  assign frame_eye_frame_start = 1'b0;
  assign frame_eye_frame_parity = 1'b0;
  assign frame_eye_abandon = 1'b0;
  assign frame_event_frame = 1'b0;
  assign frame_event_late_pose = 1'b0;
  assign frame_event_late_slice = 1'b0;
  assign frame_event_timing_error = 1'b0;

endmodule
