// =============================================================================
// slv_texel_fetch_check.sv : handshake and flow assertions of the texel fetch
// =============================================================================

module slv_texel_fetch_check
  import slv_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       lane_fetch_valid,
    input slv_pixel_tag_t             lane_fetch_tag,
    input logic                       skid_full,
    input logic           [LANES-1:0] fetch_axi_req_valid,
    input logic           [LANES-1:0] axi_fetch_req_ready,
    input slv_read_req_t  [LANES-1:0] fetch_axi_req,
    input logic           [LANES-1:0] axi_fetch_beat_valid,
    input logic           [LANES-1:0] lane_fills_idle,
    input logic                       fetch_out_head_valid,
    input slv_pixel_tag_t             fetch_out_head_tag,
    input logic                       out_fetch_ready,
    input logic                       fetch_filter_valid,
    input slv_pixel_tag_t             fetch_filter_tag,
    input logic                       advance,
    input logic                       issue_valid_q,
    input logic                       write_pixel,
    input logic                       latency_full
);

  // Lanes deliver whole quads on four consecutive cycles, within their credits
  logic [1:0] quad_pixel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_pixel_q <= '0;
    end else if (lane_fetch_valid) begin
      quad_pixel_q <= quad_pixel_q + 2'd1;
    end
  end

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) lane_fetch_valid |-> !skid_full)
  else $error("%m: pixel pushed into a full skid buffer");

  a_quad_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fetch_valid |-> (lane_fetch_tag.quad_pos == slv_quad_pos_e'(quad_pixel_q)))
  else $error("%m: quad position %0d, expected %0d", lane_fetch_tag.quad_pos, quad_pixel_q);

  a_quad_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_fetch_valid && (quad_pixel_q != 2'd3)) |=> lane_fetch_valid)
  else $error("%m: quad broken off");

  // Line requests and beats, per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fetch_axi_req_valid[lane] && !axi_fetch_req_ready[lane]) |=>
        (fetch_axi_req_valid[lane] && $stable(
        fetch_axi_req[lane]
    )))
    else $error("%m: lane %0d request dropped or changed before ready", lane);

    a_beat_expected :
    assert property (@(posedge clk) disable iff (!rst_n) axi_fetch_beat_valid[lane] |-> !lane_fills_idle[lane])
    else $error("%m: lane %0d beat with no fill outstanding", lane);
  end

  // The head pixel stays offered until taken
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch_out_head_valid && !out_fetch_ready) |=> (fetch_out_head_valid && $stable(
      fetch_out_head_tag
  )))
  else $error("%m: head pixel withdrawn");

  a_latency_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_pixel |-> !latency_full)
  else $error("%m: latency FIFO overrun");

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fetch_filter_valid, fetch_out_head_valid}
  ))
  else $error("%m: control output unknown");

  a_output_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_filter_valid |-> !$isunknown(
      fetch_filter_tag
  ))
  else $error("%m: footprint tag unknown");

  // A tag stall always ends
  localparam int unsigned STALL_LIMIT = 20000;

  logic [$clog2(STALL_LIMIT+1)-1:0] stall_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_cycles_q <= '0;
    end else if (issue_valid_q && !advance) begin
      stall_cycles_q <= (32'(stall_cycles_q) < STALL_LIMIT) ? stall_cycles_q + 1'b1 : stall_cycles_q;
    end else begin
      stall_cycles_q <= '0;
    end
  end

  a_stall_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stall_cycles_q) < STALL_LIMIT)
  else $error("%m: tag stage stalled for %0d cycles", STALL_LIMIT);

endmodule

bind slv_texel_fetch slv_texel_fetch_check #(
    .LANES(LANES)
) u_texel_fetch_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lane_fetch_valid    (lane_fetch_valid),
    .lane_fetch_tag      (lane_fetch_tag),
    .skid_full           (skid_full),
    .fetch_axi_req_valid (fetch_axi_req_valid),
    .axi_fetch_req_ready (axi_fetch_req_ready),
    .fetch_axi_req       (fetch_axi_req),
    .axi_fetch_beat_valid(axi_fetch_beat_valid),
    .lane_fills_idle     (lane_fills_idle),
    .fetch_out_head_valid(fetch_out_head_valid),
    .fetch_out_head_tag  (fetch_out_head_tag),
    .out_fetch_ready     (out_fetch_ready),
    .fetch_filter_valid  (fetch_filter_valid),
    .fetch_filter_tag    (fetch_filter_tag),
    .advance             (advance),
    .issue_valid_q       (issue_valid_q),
    .write_pixel         (write_pixel),
    .latency_full        (latency_full)
);
