// =============================================================================
// tb_slv_rr_arbiter.sv : random request test of the round-robin arbiter
// =============================================================================

module tb_slv_rr_arbiter;

  parameter int unsigned N = 5;

  localparam int unsigned CYCLES = 20000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [N-1:0] request = '0;
  logic         accept = 1'b0;
  logic [N-1:0] grant;

  always #5 clk = !clk;

  slv_rr_arbiter #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .accept (accept),
      .grant  (grant)
  );

  // ---------------------------------------------------------------------------
  // Reference pointer and checks
  // ---------------------------------------------------------------------------
  // The search starts one above the last accepted requester.
  int unsigned last = N - 1;
  int unsigned errors = 0;
  int unsigned accepts[N];

  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] requests);
    for (int step = 1; step <= N; step++) begin
      int unsigned index = (last + step) % N;
      if (requests[index]) begin
        return N'(1) << index;
      end
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (grant !== expected_grant(request)) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR %0t: grant %b for requests %b, expected %b", $time, grant, request,
                   expected_grant(request));
        end
      end
      if (accept) begin
        for (int index = 0; index < N; index++) begin
          if (grant[index]) begin
            last = index;
            accepts[index]++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    #12 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < CYCLES / 4) begin
        request = '1;
      end else begin
        request = N'($urandom);
      end
      accept = (request != '0) && ($urandom_range(99) < 70);

      if (cycle == CYCLES / 2) begin
        #1 rst_n = 1'b0;
        last = N - 1;
        #3 rst_n = 1'b1;
      end
    end

    // Every requester gets its share while all of them ask
    for (int index = 0; index < N; index++) begin
      if (accepts[index] < CYCLES / (4 * N) / 2) begin
        errors++;
        $display("ERROR: requester %0d accepted only %0d times", index, accepts[index]);
      end
    end
    if (errors == 0) begin
      $display("PASS tb_slv_rr_arbiter N=%0d", N);
    end else begin
      $display("FAIL tb_slv_rr_arbiter: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
