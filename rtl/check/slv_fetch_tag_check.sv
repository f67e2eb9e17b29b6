// =============================================================================
// slv_fetch_tag_check.sv : line state and fill order assertions
// =============================================================================

module slv_fetch_tag_check
  import slv_pkg::*;
#(
    parameter int unsigned SLICE_LINES = 64,
    parameter int unsigned SLOT_W = 6
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       frame_tag_invalidate,
    input logic                                       valid_s1,
    input logic                                       valid_s2,
    input logic                                       alloc,
    input logic                                       lookup_s2,
    input logic [      SLOT_W-1:0]                    victim_q,
    input logic                                       victim_valid_q,
    input logic [ SLICE_LINES-1:0]                    hit_lines,
    input logic [ SLICE_LINES-1:0]                    inflight_q,
    input logic [ SLICE_LINES-1:0]                    drop_lines,
    input logic [ SLICE_LINES-1:0][FETCH_COUNT_W-1:0] count_q,
    input logic [             2:0]                    uses,
    input logic                                       fill_tag_release,
    input logic [FETCH_SLOT_W-1:0]                    fill_tag_release_slot,
    input logic [ FETCH_SEQ_W-1:0]                    alloc_count_q,
    input logic [ FETCH_SEQ_W-1:0]                    release_count_q
);

  // Fill number of each line's last allocation
  logic [SLICE_LINES-1:0][FETCH_SEQ_W-1:0] fill_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_number_q <= '0;
    end else if (alloc) begin
      fill_number_q[victim_q] <= alloc_count_q;
    end
  end

  // Allocation
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> victim_valid_q && (count_q[victim_q] == '0) && !inflight_q[victim_q])
  else
    $error("%m: line %0d refilled with count %0d or a fill in flight", victim_q, count_q[victim_q]);

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s2 |-> $onehot0(hit_lines))
  else $error("%m: a line is held twice");

  a_invalidate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_tag_invalidate |-> !valid_s1 && !valid_s2)
  else $error("%m: tags dropped under a lookup");

  // Fills are released exactly once and in allocation order
  a_release_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_tag_release |-> inflight_q[fill_tag_release_slot[SLOT_W-1:0]])
  else $error("%m: line %0d released with no fill in flight", fill_tag_release_slot);

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_tag_release |-> (fill_number_q[fill_tag_release_slot[SLOT_W-1:0]] == release_count_q))
  else
    $error(
        "%m: fill %0d released out of order at %0d",
        fill_number_q[fill_tag_release_slot[SLOT_W-1:0]],
        release_count_q
    );

  a_release_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) fill_tag_release |-> (alloc_count_q != release_count_q))
  else $error("%m: release with no fill outstanding");

  // Pending counts never fall below zero or wrap
  for (genvar line = 0; line < SLICE_LINES; line++) begin : g_line
    a_count_floor :
    assert property (@(posedge clk) disable iff (!rst_n) drop_lines[line] |-> (count_q[line] != '0))
    else $error("%m: count of line %0d below zero", line);

    a_count_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lookup_s2 && hit_lines[line]) |-> (32'(count_q[line]) + 32'(uses) < 2 ** FETCH_COUNT_W))
    else $error("%m: count of line %0d wraps", line);
  end

endmodule

bind slv_fetch_tag slv_fetch_tag_check #(
    .SLICE_LINES(SLICE_LINES),
    .SLOT_W     (SLOT_W)
) u_fetch_tag_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .frame_tag_invalidate (frame_tag_invalidate),
    .valid_s1             (valid_s1),
    .valid_s2             (valid_s2),
    .alloc                (alloc),
    .lookup_s2            (lookup_s2),
    .victim_q             (victim_q),
    .victim_valid_q       (victim_valid_q),
    .hit_lines            (hit_lines),
    .inflight_q           (inflight_q),
    .drop_lines           (drop_lines),
    .count_q              (count_q),
    .uses                 (uses),
    .fill_tag_release     (fill_tag_release),
    .fill_tag_release_slot(fill_tag_release_slot),
    .alloc_count_q        (alloc_count_q),
    .release_count_q      (release_count_q)
);
