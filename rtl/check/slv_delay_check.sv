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
      (out_valid == in_valid) && (!out_valid || (out_data == in_data)))
    else $error("%m: zero-latency delay does not pass its input through");
  end else begin : g_latency

    // Cycles since reset, saturating at the latency
    logic [31:0] cycles_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cycles_q <= '0;
      end else if (cycles_q < LATENCY) begin
        cycles_q <= cycles_q + 32'd1;
      end
    end

    a_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_q >= LATENCY) |-> (out_valid == $past(
        in_valid, LATENCY
    )))
    else $error("%m: valid not delayed by %0d cycles", LATENCY);

    a_data_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_q >= LATENCY) && out_valid |-> (out_data == $past(
        in_data, LATENCY
    )))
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
