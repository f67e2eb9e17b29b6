// =============================================================================
// slv_delay_check.sv : fixed-latency pipeline assertions
// =============================================================================

module slv_delay_check #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned LATENCY = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data
);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_valid}))
  else $error("%m: valid unknown");

  if (LATENCY == 0) begin : g_wire
    a_wire :
    assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid == in_valid) && (!out_valid || (out_data === in_data)))
    else $error("%m: zero-latency delay does not pass its input through");
  end else begin : g_latency

    // Valid and data parity of every stage, which a reset empties as it does the pipeline
    logic [LATENCY-1:0] valid_history_q;
    logic [LATENCY-1:0] parity_history_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_history_q  <= '0;
        parity_history_q <= '0;
      end else begin
        valid_history_q  <= LATENCY'({valid_history_q, in_valid});
        parity_history_q <= LATENCY'({parity_history_q, ^in_data});
      end
    end

    a_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history_q[LATENCY-1])
    else $error("%m: valid not delayed by %0d cycles", LATENCY);

    a_data_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> ((^out_data) === parity_history_q[LATENCY-1]))
    else $error("%m: data not delayed by %0d cycles", LATENCY);
  end

endmodule

bind slv_delay slv_delay_check #(
    .WIDTH  (WIDTH),
    .LATENCY(LATENCY)
) u_delay_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);
