// =============================================================================
// slv_blend_check.sv : pass order and latency assertions of the blend
// =============================================================================

module slv_blend_check
  import slv_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           filter_blend_valid,
    input slv_pixel_tag_t filter_blend_tag,
    input logic           blend_out_valid,
    input slv_pixel_tag_t blend_out_tag
);

  localparam int unsigned QUAD_PIXELS = 4;

  // First passes waiting for their second pass, per quad position
  logic [QUAD_PIXELS-1:0] first_pass_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pass_held <= '0;
    end else if (filter_blend_valid) begin
      first_pass_held[filter_blend_tag.quad_pos] <= !filter_blend_tag.last_pass;
    end
  end

  // Last passes in flight, for the latency check
  logic           [BLEND_LATENCY-1:0] last_pass_valid;
  slv_pixel_tag_t [BLEND_LATENCY-1:0] last_pass_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pass_valid <= '0;
    end else begin
      last_pass_valid <= {
        last_pass_valid[BLEND_LATENCY-2:0], filter_blend_valid && filter_blend_tag.last_pass
      };
    end
  end

  always_ff @(posedge clk) begin
    last_pass_tag <= {last_pass_tag[BLEND_LATENCY-2:0], filter_blend_tag};
  end

  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(blend_out_valid))
  else $error("%m: blend_out_valid unknown");

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) filter_blend_valid |-> !$isunknown(
      filter_blend_tag
  ))
  else $error("%m: pixel tag unknown");

  a_pass_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_blend_valid |-> (filter_blend_tag.first_pass || filter_blend_tag.last_pass))
  else $error("%m: pixel in neither pass");

  a_second_pass_follows_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (filter_blend_valid && !filter_blend_tag.first_pass)
      |-> first_pass_held[filter_blend_tag.quad_pos])
  else
    $error("%m: second pass without a first pass at quad position %0d", filter_blend_tag.quad_pos);

  a_first_pass_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (filter_blend_valid && filter_blend_tag.first_pass)
      |-> !first_pass_held[filter_blend_tag.quad_pos])
  else $error("%m: first pass overwritten before its second pass");

  a_output_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend_out_valid == last_pass_valid[BLEND_LATENCY-1])
  else
    $error(
        "%m: output valid %b, a last pass entered %0d cycles ago: %b",
        blend_out_valid,
        BLEND_LATENCY,
        last_pass_valid[BLEND_LATENCY-1]
    );

  a_output_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend_out_valid |-> (blend_out_tag == last_pass_tag[BLEND_LATENCY-1]))
  else $error("%m: output tag %h, expected %h", blend_out_tag, last_pass_tag[BLEND_LATENCY-1]);

  a_output_only_last_pass :
  assert property (@(posedge clk) disable iff (!rst_n) blend_out_valid |-> blend_out_tag.last_pass)
  else $error("%m: output of a pixel that has another pass to come");

endmodule

bind slv_blend slv_blend_check u_blend_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .filter_blend_valid(filter_blend_valid),
    .filter_blend_tag  (filter_blend_tag),
    .blend_out_valid   (blend_out_valid),
    .blend_out_tag     (blend_out_tag)
);
