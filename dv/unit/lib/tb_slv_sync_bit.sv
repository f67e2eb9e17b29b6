// =============================================================================
// tb_slv_sync_bit.sv : level synchronizer test on unrelated clocks
// =============================================================================

module tb_slv_sync_bit;

  parameter int unsigned STAGES = 2;
  parameter int unsigned DST_HALF = 7;

  localparam int unsigned CHANGES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic async_in = 1'b0;
  logic sync_out;

  always #(DST_HALF) clk = !clk;

  slv_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The output follows within STAGES + 1 edges and changes once per change.
  int unsigned errors = 0;
  int unsigned edges_since_change = 0;
  int unsigned input_changes = 0;
  int unsigned output_changes = 0;
  logic        last_out = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      edges_since_change++;
      if ((edges_since_change > STAGES + 1) && (sync_out !== async_in)) begin
        errors++;
        $display("ERROR %0t: output %b behind input %b", $time, sync_out, async_in);
      end
      if (sync_out !== last_out) begin
        output_changes++;
      end
      last_out = sync_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    #(3 * DST_HALF + 1);
    rst_n = 1'b1;
    for (int change = 0; change < CHANGES; change++) begin
      #((2 * STAGES + 4) * DST_HALF + $urandom_range(20 * DST_HALF));
      async_in           = !async_in;
      edges_since_change = 0;
      input_changes++;
    end
    #((2 * STAGES + 4) * DST_HALF);

    // A reset returns the output to its reset value at once
    rst_n = 1'b0;
    #1;
    if (sync_out !== 1'b0) begin
      errors++;
      $display("ERROR %0t: output %b in reset", $time, sync_out);
    end

    if (output_changes != input_changes) begin
      errors++;
      $display("ERROR: %0d output changes for %0d input changes", output_changes, input_changes);
    end
    if (errors == 0) begin
      $display("PASS tb_slv_sync_bit STAGES=%0d changes=%0d", STAGES, input_changes);
    end else begin
      $display("FAIL tb_slv_sync_bit: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
