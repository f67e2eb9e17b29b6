// =============================================================================
// slv_fifo_check.sv : FIFO usage and occupancy assertions
// =============================================================================

module slv_fifo_check #(
    parameter int unsigned DEPTH         = 4,
    parameter int unsigned RAM_MIN_DEPTH = 16,
    parameter int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // Usage
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("%m: push or pop unknown");

  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("%m: push while full");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("%m: pop while empty");

  // Occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("%m: count %0d above depth", count);

  a_full_count :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)))
  else $error("%m: full disagrees with count");

  a_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> empty)
  else $error("%m: data shown with count zero");

  // Register storage shows every entry at once, the RAM's head queue within three cycles
  if (DEPTH < RAM_MIN_DEPTH) begin : g_flops
    a_empty_exact :
    assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
    else $error("%m: empty disagrees with count");
  end else begin : g_ram
    a_empty_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (empty && (count != '0)) [* 2] |=> !(empty && (count != '0)))
    else $error("%m: entries held back from the head");
  end

endmodule

bind slv_fifo slv_fifo_check #(
    .DEPTH        (DEPTH),
    .RAM_MIN_DEPTH(RAM_MIN_DEPTH),
    .COUNT_W      (COUNT_W)
) u_fifo_check (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
