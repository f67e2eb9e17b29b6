// =============================================================================
// slv_grid_fetch_check.sv : grid fetch assertions
// =============================================================================

module slv_grid_fetch_check
  import slv_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 frame_grid_frame_start,
    input logic                                 grid_axi_req_valid,
    input logic                                 axi_grid_req_ready,
    input slv_read_req_t                        grid_axi_req,
    input logic                                 axi_grid_beat_valid,
    input logic                                 axi_grid_beat_last,
    input logic                                 track_empty,
    input logic                                 beat_last,
    input logic          [ EYES-1:0][SLICE_W:0] rows_loaded_q,
    input logic          [ EYES-1:0][SLICE_W:0] fetch_limit_q,
    input logic          [SLICE_W:0]            rows_total_q
);

  // ---------------------------------------------------------------------------
  // Request handshake
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    grid_axi_req_valid && !axi_grid_req_ready |=> grid_axi_req_valid && $stable(
      grid_axi_req
  ))
  else $error("%m: grid read request dropped or changed before it was taken");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      grid_axi_req_valid
  ) && (!grid_axi_req_valid || !$isunknown(
      grid_axi_req
  )))
  else $error("%m: grid read request unknown");

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) axi_grid_beat_valid |-> !track_empty)
  else $error("%m: grid beat with no read in flight");

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_grid_beat_valid |-> (axi_grid_beat_last == beat_last))
  else $error("%m: grid beat LAST out of step with the beat count");

  // ---------------------------------------------------------------------------
  // Ring
  // ---------------------------------------------------------------------------
  for (genvar eye = 0; eye < EYES; eye++) begin : g_eye
    a_ring_capacity :
    assert property (@(posedge clk) disable iff (!rst_n) rows_loaded_q[eye] <= fetch_limit_q[eye])
    else $error("%m: eye %0d holds more than three rows", eye);

    a_rows_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || frame_grid_frame_start)
      rows_loaded_q[eye] <= rows_total_q)
    else $error("%m: eye %0d loaded more rows than the grid has", eye);
  end

endmodule

bind slv_grid_fetch slv_grid_fetch_check u_grid_fetch_check (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .frame_grid_frame_start(frame_grid_frame_start),
    .grid_axi_req_valid    (grid_axi_req_valid),
    .axi_grid_req_ready    (axi_grid_req_ready),
    .grid_axi_req          (grid_axi_req),
    .axi_grid_beat_valid   (axi_grid_beat_valid),
    .axi_grid_beat_last    (axi_grid_beat.last),
    .track_empty           (track_empty),
    .beat_last             (beat_last),
    .rows_loaded_q         (rows_loaded_q),
    .fetch_limit_q         (fetch_limit_q),
    .rows_total_q          (rows_total_q)
);
