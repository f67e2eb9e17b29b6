// =============================================================================
// slv_stream_out_props.sv : proof harness of the stream output
// =============================================================================

module slv_stream_out_props
  import slv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input slv_global_cfg_t               cdc_eye_global,
    input logic                          frame_eye_running,
    input logic                          frame_eye_size_hold,
    input logic                          frame_eye_frame_parity,
    input logic                          disp_line_start,
    input logic            [COORD_W-1:0] disp_line_index,
    input logic                          blend_out_valid,
    input slv_pixel_tag_t                blend_out_tag,
    input logic            [PIXEL_W-1:0] blend_out_pixel,
    input logic                          fetch_out_head_valid,
    input slv_pixel_tag_t                fetch_out_head_tag,
    input logic                          axis_tready
);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic      [TDATA_W-1:0] axis_tdata;
  logic                    axis_tvalid;
  logic                    axis_tuser;
  logic                    axis_tlast;

  // Outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    out_fetch_ready;
  slv_slot_t               out_raygen_slot;
  slv_slot_t               out_raygen_skip_slot;
  logic                    out_event_underflow;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_stream_out #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_stream (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cdc_eye_global        (cdc_eye_global),
      .frame_eye_running     (frame_eye_running),
      .frame_eye_size_hold   (frame_eye_size_hold),
      .frame_eye_frame_parity(frame_eye_frame_parity),
      .disp_line_start       (disp_line_start),
      .disp_line_index       (disp_line_index),
      .blend_out_valid       (blend_out_valid),
      .blend_out_tag         (blend_out_tag),
      .blend_out_pixel       (blend_out_pixel),
      .fetch_out_head_valid  (fetch_out_head_valid),
      .fetch_out_head_tag    (fetch_out_head_tag),
      .out_fetch_ready       (out_fetch_ready),
      .raygen_out_valid      (1'b0),
      .raygen_out_tag        ('0),
      .out_raygen_slot       (out_raygen_slot),
      .out_raygen_skip_slot  (out_raygen_skip_slot),
      .axis_tdata            (axis_tdata),
      .axis_tvalid           (axis_tvalid),
      .axis_tready           (axis_tready),
      .axis_tuser            (axis_tuser),
      .axis_tlast            (axis_tlast),
      .out_event_underflow   (out_event_underflow)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Offered beat
  // ---------------------------------------------------------------------------
  logic               offered_q;
  logic [TDATA_W-1:0] offered_data_q;
  logic               offered_user_q;
  logic               offered_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q      <= 1'b0;
      offered_data_q <= '0;
      offered_user_q <= 1'b0;
      offered_last_q <= 1'b0;
    end else begin
      offered_q      <= axis_tvalid && !axis_tready;
      offered_data_q <= axis_tdata;
      offered_user_q <= axis_tuser;
      offered_last_q <= axis_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet : assert (!axis_tvalid || !started_q);
    end else begin
      a_beat_held :
      assert (!offered_q || (axis_tvalid && (axis_tdata == offered_data_q) &&
                             (axis_tuser == offered_user_q) && (axis_tlast == offered_last_q)));
      a_padding : assert (!axis_tvalid || ((axis_tdata >> PIXEL_W) == '0));
    end
  end

endmodule
