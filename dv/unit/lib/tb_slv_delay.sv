// =============================================================================
// tb_slv_delay.sv : random traffic test of the fixed-latency pipeline
// =============================================================================

module tb_slv_delay;

  parameter int unsigned WIDTH = 12;
  parameter int unsigned LATENCY = 3;
  parameter bit GATE_DATA = 1'b1;

  localparam int unsigned CYCLES = 20000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_valid = 1'b0;
  logic [WIDTH-1:0] in_data = '0;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  always #5 clk = !clk;

  slv_delay #(
      .WIDTH    (WIDTH),
      .LATENCY  (LATENCY),
      .GATE_DATA(GATE_DATA)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  // ---------------------------------------------------------------------------
  // Reference pipeline and checks
  // ---------------------------------------------------------------------------
  // Index 0 is what the outputs show in the current cycle. Ungated data is
  // checked on every cycle, with or without a valid.
  bit                      model_valid   [LATENCY+1];
  logic        [WIDTH-1:0] model_data    [LATENCY+1];
  int unsigned             errors = 0;
  int unsigned             transfers = 0;

  always @(posedge clk) begin
    model_valid[LATENCY] = in_valid && rst_n;
    model_data[LATENCY]  = in_data;
    if (rst_n) begin
      if (out_valid !== model_valid[0]) begin
        errors++;
        $display("ERROR %0t: out_valid %b, expected %b", $time, out_valid, model_valid[0]);
      end else if ((out_valid || !GATE_DATA) && (out_data !== model_data[0])) begin
        errors++;
        $display("ERROR %0t: out_data %h, expected %h", $time, out_data, model_data[0]);
      end
      transfers += out_valid;
    end
    for (int stage = 0; stage < LATENCY; stage++) begin
      model_valid[stage] = model_valid[stage+1];
      model_data[stage]  = model_data[stage+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    #12 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      in_valid = ($urandom_range(99) < 60);
      in_data  = WIDTH'($urandom);

      // Reset in mid-traffic clears every valid in flight
      if (cycle == CYCLES / 2) begin
        #1 rst_n = 1'b0;
        for (int stage = 0; stage <= LATENCY; stage++) begin
          model_valid[stage] = 1'b0;
        end
        #3 rst_n = 1'b1;
      end
    end

    if (transfers < CYCLES / 3) begin
      errors++;
      $display("ERROR: only %0d transfers", transfers);
    end
    if (errors == 0) begin
      $display("PASS tb_slv_delay LATENCY=%0d GATE_DATA=%0d transfers=%0d", LATENCY, GATE_DATA,
               transfers);
    end else begin
      $display("FAIL tb_slv_delay: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
