// =============================================================================
// slv_lane_pipe.sv : fixed delay of lane data, no reset
// =============================================================================

module slv_lane_pipe #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned LATENCY = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (LATENCY == 0) begin : g_wire

    assign out_data = in_data;

  end else begin : g_stages

    logic [LATENCY-1:0][WIDTH-1:0] data_q;

    always_ff @(posedge clk) begin
      data_q[0] <= in_data;
    end

    for (genvar stage = 1; stage < LATENCY; stage++) begin : g_link
      always_ff @(posedge clk) begin
        data_q[stage] <= data_q[stage-1];
      end
    end

    assign out_data = data_q[LATENCY-1];

  end

endmodule
