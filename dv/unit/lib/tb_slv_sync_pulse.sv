// =============================================================================
// tb_slv_sync_pulse.sv : pulse crossing test on unrelated clocks
// =============================================================================

module tb_slv_sync_pulse;

  parameter int unsigned SRC_HALF = 5;
  parameter int unsigned DST_HALF = 7;

  localparam int unsigned STAGES = 2;
  localparam int unsigned PULSES = 500;
  // Source cycles between pulses that the destination resolves one by one
  localparam int unsigned MIN_GAP = (2 * (STAGES + 1) * DST_HALF) / (2 * SRC_HALF) + 2;

  logic src_clk = 1'b0;
  logic src_rst_n = 1'b0;
  logic src_pulse = 1'b0;
  logic dst_clk = 1'b0;
  logic dst_rst_n = 1'b0;
  logic dst_pulse;

  always #(SRC_HALF) src_clk = !src_clk;
  always #(DST_HALF) dst_clk = !dst_clk;

  slv_sync_pulse #(
      .STAGES(STAGES)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned errors = 0;

  always @(posedge src_clk) begin
    if (src_rst_n && src_pulse) begin
      sent++;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_rst_n) begin
      if (dst_pulse) begin
        received++;
        if (received > sent) begin
          errors++;
          $display("ERROR %0t: pulse %0d received, %0d sent", $time, received, sent);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    #(4 * SRC_HALF + 4 * DST_HALF);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    for (int pulse = 0; pulse < PULSES; pulse++) begin
      repeat (MIN_GAP + $urandom_range(6)) @(negedge src_clk);
      src_pulse = 1'b1;
      @(negedge src_clk);
      src_pulse = 1'b0;

      // Each pulse arrives before the next one leaves
      repeat (STAGES + 2) @(posedge dst_clk);
      if (received != sent) begin
        errors++;
        $display("ERROR %0t: %0d pulses received, %0d sent", $time, received, sent);
        received = sent;
      end
    end

    if (errors == 0) begin
      $display("PASS tb_slv_sync_pulse pulses=%0d", received);
    end else begin
      $display("FAIL tb_slv_sync_pulse: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
