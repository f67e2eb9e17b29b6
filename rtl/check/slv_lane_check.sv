// =============================================================================
// slv_lane_check.sv : quad order, table read and latency of a lane
// =============================================================================

module slv_lane_check
  import slv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         lane_table_read,
    input logic                         lane_table_bank,
    input logic           [LAYER_W-1:0] lane_table_layer,
    input logic                         raygen_lane_valid,
    input slv_pixel_tag_t               raygen_lane_tag,
    input slv_lane_job_t                raygen_lane_job,
    input logic                         lane_fetch_valid,
    input slv_pixel_tag_t               lane_fetch_tag,
    input slv_sample_t                  lane_fetch_sample
);

  localparam int unsigned SLOT_W = $clog2(LANE_LATENCY);

  // Pixels in flight, for the latency check. The tags sit in a ring written
  // every cycle, so that the entry about to be written is the one from
  // LANE_LATENCY cycles before. It replaces a shift register of the same
  // length, which the simulator would move whole every cycle.
  logic           [LANE_LATENCY-1:0] pixel_valid;
  slv_pixel_tag_t                    pixel_tag      [LANE_LATENCY];
  logic           [      SLOT_W-1:0] pixel_slot_q;
  slv_pixel_tag_t                    pixel_tag_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid  <= '0;
      pixel_slot_q <= '0;
    end else begin
      pixel_valid  <= {pixel_valid[LANE_LATENCY-2:0], raygen_lane_valid};
      pixel_slot_q <= (32'(pixel_slot_q) == LANE_LATENCY - 1) ? '0 : pixel_slot_q + SLOT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    pixel_tag[pixel_slot_q] <= raygen_lane_tag;
  end

  assign pixel_tag_late = pixel_tag[pixel_slot_q];

  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(lane_fetch_valid))
  else $error("%m: lane_fetch_valid unknown");

  a_sample_known :
  assert property (@(posedge clk) disable iff (!rst_n) lane_fetch_valid |-> !$isunknown(
      {lane_fetch_tag, lane_fetch_sample}
  ))
  else $error("%m: sample or tag unknown");

  // The level of a quad is formed over its four consecutive pixels
  a_quad_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (raygen_lane_valid && raygen_lane_tag.quad_pos != QUAD_BOTTOM_RIGHT)
      |=> (raygen_lane_valid && raygen_lane_tag.quad_pos == $past(
      raygen_lane_tag.quad_pos
  ) + 2'd1))
  else $error("%m: quad pixels not on consecutive cycles");

  a_quad_same_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (raygen_lane_valid && raygen_lane_tag.quad_pos != QUAD_TOP_LEFT)
      |-> (raygen_lane_job == $past(
      raygen_lane_job
  )))
  else $error("%m: job changed inside a quad");

  a_table_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      raygen_lane_valid |-> (lane_table_read && lane_table_bank == raygen_lane_tag.bank &&
                             lane_table_layer == raygen_lane_job.layer))
  else $error("%m: table read does not follow the pixel");

  a_output_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fetch_valid == pixel_valid[LANE_LATENCY-1])
  else $error("%m: output valid does not follow the input by LANE_LATENCY cycles");

  a_tag_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fetch_valid |-> (lane_fetch_tag == pixel_tag_late))
  else $error("%m: tag changed on its way through the lane");

  a_idle_sample_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lane_fetch_valid |-> (lane_fetch_sample == '0))
  else $error("%m: sample not cleared without a pixel");

  a_hit_line_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_fetch_valid && lane_fetch_sample.hit) |-> !$isunknown(
      lane_fetch_sample.line
  ))
  else $error("%m: hit with an unknown line");

  a_clamped_fraction :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_fetch_valid && lane_fetch_sample.hit) |->
      (lane_fetch_sample.tiles_per_row != '0 &&
       (lane_fetch_sample.x >> 3) < COORD_W'(lane_fetch_sample.tiles_per_row)))
  else $error("%m: texel column beyond its level");

endmodule

bind slv_lane slv_lane_check u_lane_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_table_read  (lane_table_read),
    .lane_table_bank  (lane_table_bank),
    .lane_table_layer (lane_table_layer),
    .raygen_lane_valid(raygen_lane_valid),
    .raygen_lane_tag  (raygen_lane_tag),
    .raygen_lane_job  (raygen_lane_job),
    .lane_fetch_valid (lane_fetch_valid),
    .lane_fetch_tag   (lane_fetch_tag),
    .lane_fetch_sample(lane_fetch_sample)
);
