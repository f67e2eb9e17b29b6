// =============================================================================
// slv_raygen_check.sv : ray generator assertions
// =============================================================================

module slv_raygen_check
  import slv_pkg::*;
  import slv_raygen_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic          [      CREDIT_W-1:0] credit_q,
    input logic          [               2:0] fetch_raygen_credit,
    input logic                               issue,
    input logic                               quad_start,
    input logic                               record_push,
    input logic                               record_flush,
    input logic          [RECORD_COUNT_W-1:0] record_count_q,
    input logic                               raygen_lane_valid,
    input slv_quad_pos_e                      raygen_lane_quad_pos,
    input logic                               raygen_eye_frame_done,
    input logic                               raygen_eye_slice_done,
    input logic                               late_drop,
    input logic                               record_begin,
    input logic                               head_first,
    input logic                               head_late,
    input logic                               pair_skip_q
);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  a_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CREDIT_W'(SKID_PIXELS))
  else $error("%m: more credits than skid places");

  a_credit_covers_quad :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && quad_start |-> credit_q >= CREDIT_W'(4))
  else $error("%m: quad issued without four credits");

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push && !record_flush |-> record_count_q < RECORD_COUNT_W'(RECORD_DEPTH))
  else $error("%m: cell record pushed into a full queue");

  // ---------------------------------------------------------------------------
  // Pixel stream
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(raygen_lane_valid))
  else $error("%m: pixel valid unknown");

  // A quad's pixels come on four consecutive cycles
  a_quad_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    raygen_lane_valid && (raygen_lane_quad_pos != QUAD_BOTTOM_RIGHT) |=>
      raygen_lane_valid &&
      (raygen_lane_quad_pos == slv_quad_pos_e'($past(
      raygen_lane_quad_pos
  ) + 2'd1)))
  else $error("%m: quad pixels not on consecutive cycles");

  a_frame_done_with_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    raygen_eye_frame_done |-> raygen_eye_slice_done)
  else $error("%m: frame done without slice done");

  // ---------------------------------------------------------------------------
  // Late records and skipped pairs
  // ---------------------------------------------------------------------------
  a_drop_not_begun :
  assert property (@(posedge clk) disable iff (!rst_n) late_drop |-> record_begin && !issue)
  else $error("%m: record dropped after its first pixel");

  // Cells that reach the stream are always the last ones of their row, so a
  // cell still ahead of the stream is dropped only with its whole pair
  a_drop_whole_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_drop && !head_late && !head_first |-> pair_skip_q)
  else $error("%m: cell dropped ahead of the stream after its pair began");

  a_credit_return_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fetch_raygen_credit))
  else $error("%m: credit return unknown");

endmodule

bind slv_raygen slv_raygen_check u_raygen_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .credit_q             (credit_q),
    .fetch_raygen_credit  (fetch_raygen_credit),
    .issue                (issue),
    .quad_start           (quad_start),
    .record_push          (record_push),
    .record_flush         (record_flush),
    .record_count_q       (record_count_q),
    .raygen_lane_valid    (raygen_lane_valid),
    .raygen_lane_quad_pos (raygen_lane_tag.quad_pos),
    .raygen_eye_frame_done(raygen_eye_frame_done),
    .raygen_eye_slice_done(raygen_eye_slice_done),
    .late_drop            (late_drop),
    .record_begin         (record_begin),
    .head_first           (head_first),
    .head_late            (record_late_q[record_rd_q]),
    .pair_skip_q          (pair_skip_q)
);
