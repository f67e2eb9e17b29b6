// =============================================================================
// slv_fifo_props.sv : proof harness of the FIFO
// =============================================================================

module slv_fifo_props #(
    parameter int unsigned WIDTH         = 4,
    parameter int unsigned DEPTH         = 3,
    parameter int unsigned RAM_MIN_DEPTH = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             watch
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HIDDEN_LIMIT = 2;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [  WIDTH-1:0] pop_data;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  slv_fifo #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .RAM_MIN_DEPTH(RAM_MIN_DEPTH)
  ) u_fifo (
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

  // ---------------------------------------------------------------------------
  // Reset and usage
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
    if (rst_n) begin
      assume (!(push && full));
      assume (!(pop && empty));
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy model
  // ---------------------------------------------------------------------------
  logic [COUNT_W:0] entries_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
    end else begin
      entries_q <= entries_q + (COUNT_W + 1)'(push) - (COUNT_W + 1)'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------
  // One push, chosen freely, is followed to its pop. Its data must leave
  // exactly when every entry pushed ahead of it has left.
  logic             watched_q;
  logic [WIDTH-1:0] watched_data_q;
  logic [COUNT_W:0] ahead_q;
  logic             watched_pop;

  assign watched_pop = watched_q && pop && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_q      <= 1'b0;
      watched_data_q <= '0;
      ahead_q        <= '0;
    end else if (watched_q) begin
      watched_q <= !watched_pop;
      if (pop) begin
        ahead_q <= ahead_q - (COUNT_W + 1)'(1);
      end
    end else if (push && watch) begin
      watched_q      <= 1'b1;
      watched_data_q <= push_data;
      ahead_q        <= entries_q - (COUNT_W + 1)'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Head shown within a bound
  // ---------------------------------------------------------------------------
  logic [1:0] hidden_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hidden_q <= '0;
    end else if (empty && (entries_q != '0)) begin
      hidden_q <= (hidden_q == 2'd3) ? hidden_q : hidden_q + 2'd1;
    end else begin
      hidden_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_count : assert ((COUNT_W + 1)'(count) == entries_q);
      a_full : assert (full == (entries_q == (COUNT_W + 1)'(DEPTH)));
      a_empty_none : assert (!(entries_q == '0) || empty);
      a_order : assert (!watched_pop || (pop_data == watched_data_q));
      a_watched_inside : assert (!watched_q || (ahead_q < entries_q));
      a_head_shown : assert (hidden_q <= 2'(HIDDEN_LIMIT));
      if (DEPTH < RAM_MIN_DEPTH) begin
        a_empty_exact : assert (empty == (entries_q == '0));
      end
    end
  end

endmodule
