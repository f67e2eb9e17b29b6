// =============================================================================
// slv_binner_align.sv : data delay line that lines up parallel paths
// =============================================================================

module slv_binner_align #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned LATENCY = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (LATENCY == 0) begin : g_wire

    logic unused_clock;

    assign unused_clock = clk;
    assign out_data     = in_data;

  end else begin : g_stages

    logic [LATENCY-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk) begin
      stage_q[0] <= in_data;
      for (int stage = 1; stage < LATENCY; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end

    assign out_data = stage_q[LATENCY-1];

  end

endmodule
