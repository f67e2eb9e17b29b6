// =============================================================================
// slv_delay.sv : fixed-latency valid and data pipeline
// =============================================================================

module slv_delay #(
    parameter int unsigned WIDTH     = 32,
    parameter int unsigned LATENCY   = 1,
    // Set to 0 where the data travels beside a free-running datapath, so that
    // every stage loads on every clock as the datapath's own registers do
    parameter bit          GATE_DATA = 1'b1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  if (LATENCY == 0) begin : g_wire

    assign out_valid = in_valid;
    assign out_data  = in_data;

  end else begin : g_stages

    logic [LATENCY-1:0]            valid_q;
    logic [LATENCY-1:0][WIDTH-1:0] data_q;
    logic [LATENCY-1:0]            stage_valid;
    logic [LATENCY-1:0][WIDTH-1:0] stage_data;

    assign stage_valid[0] = in_valid;
    assign stage_data[0]  = in_data;

    for (genvar stage = 1; stage < LATENCY; stage++) begin : g_link
      assign stage_valid[stage] = valid_q[stage-1];
      assign stage_data[stage]  = data_q[stage-1];
    end

    // Valid chain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= stage_valid;
      end
    end

    // Data chain, loaded behind a valid or on every clock
    logic [LATENCY-1:0] data_load;

    assign data_load = GATE_DATA ? stage_valid : '1;

    for (genvar stage = 0; stage < LATENCY; stage++) begin : g_data
      always_ff @(posedge clk) begin
        if (data_load[stage]) begin
          data_q[stage] <= stage_data[stage];
        end
      end
    end

    assign out_valid = valid_q[LATENCY-1];
    assign out_data  = data_q[LATENCY-1];

  end

endmodule
