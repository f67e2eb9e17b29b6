// =============================================================================
// slv_fifo_check.sv : FIFO usage and occupancy assertions
// =============================================================================

module slv_fifo_check #(
    parameter int unsigned WIDTH         = 32,
    parameter int unsigned DEPTH         = 4,
    parameter int unsigned RAM_MIN_DEPTH = 16,
    parameter int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Shadow queue
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] shadow_q       [DEPTH];
  logic [PTR_W-1:0] shadow_wr_q;
  logic [PTR_W-1:0] shadow_rd_q;
  logic [COUNT_W:0] shadow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
    end else begin
      if (push) begin
        shadow_wr_q <= (shadow_wr_q == LAST_SLOT) ? '0 : shadow_wr_q + PTR_W'(1);
      end
      if (pop) begin
        shadow_rd_q <= (shadow_rd_q == LAST_SLOT) ? '0 : shadow_rd_q + PTR_W'(1);
      end
      shadow_count_q <= shadow_count_q + (COUNT_W + 1)'(push) - (COUNT_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      shadow_q[shadow_wr_q] <= push_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Usage
  // ---------------------------------------------------------------------------
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("%m: push or pop unknown");

  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("%m: push while full");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("%m: pop while empty");

  // ---------------------------------------------------------------------------
  // Order and occupancy
  // ---------------------------------------------------------------------------
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (pop_data === shadow_q[shadow_rd_q]))
  else
    $error(
        "%m: popped %h, %h was pushed first", $sampled(pop_data), $sampled(shadow_q[shadow_rd_q])
    );

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) (COUNT_W + 1)'(count) == shadow_count_q)
  else
    $error(
        "%m: count %0d after %0d more pushes than pops", $sampled(count), $sampled(shadow_count_q)
    );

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
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .RAM_MIN_DEPTH(RAM_MIN_DEPTH),
    .COUNT_W      (COUNT_W)
) u_fifo_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .full     (full),
    .empty    (empty),
    .count    (count)
);
