// =============================================================================
// tb_reset_from_x.sv : control outputs known after reset from unknown state
// =============================================================================

module tb_reset_from_x #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_sb_pkg::*;

  localparam int RESET_CYCLES = 40;
  localparam int RUN_CYCLES = 2000;
  localparam int FIRST_LINE = 250;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Every flop and macro word of the block starts unknown. The models hold
  // the ports idle, and no register is written.
  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("reset_from_x"),
      .WATCHDOG_CYCLES(20_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  localparam int OUTPUTS = 12;
  localparam string NAMES[OUTPUTS] = '{
      "pose_ready",
      "axi_arvalid",
      "axi_rready",
      "left_tvalid",
      "left_tuser",
      "left_tlast",
      "right_tvalid",
      "right_tuser",
      "right_tlast",
      "apb_pready",
      "apb_pslverr",
      "irq"
  };

  logic [OUTPUTS-1:0] controls;
  assign controls = {
    u_env.irq,
    u_env.apb_pslverr,
    u_env.apb_pready,
    u_env.right_tlast,
    u_env.right_tuser,
    u_env.right_tvalid,
    u_env.left_tlast,
    u_env.left_tuser,
    u_env.left_tvalid,
    u_env.axi_rready,
    u_env.axi_arvalid,
    u_env.pose_ready
  };

  int errors = 0;
  int unknown_cycles[OUTPUTS];
  logic [OUTPUTS-1:0] reset_values;

  // Sampled on the falling edge, away from the block's own edges
  task automatic check_known(input string phase);
    for (int k = 0; k < OUTPUTS; k++) begin
      if (controls[k] !== 1'b0 && controls[k] !== 1'b1) begin
        unknown_cycles[k]++;
        if (unknown_cycles[k] == 1) begin
          errors++;
          $display("ERROR %0t: %s is %b %s", $time, NAMES[k], controls[k], phase);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    // Both resets are low from time zero and reach every flop within a few
    // edges of their clocks
    u_env.assert_resets();
    repeat (RESET_CYCLES) @(negedge u_env.pclk);
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge u_env.clk) check_known("in reset");
    end

    reset_values = controls;
    u_env.release_resets();

    // Idle ports, with line strobes so that the line logic runs
    u_env.u_display.start(FIRST_LINE);
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge u_env.clk) check_known("after reset");
    end

    for (int k = 0; k < OUTPUTS; k++)
    $display(
        "FIGURE %-12s %b in reset, %b at the end, unknown for %0d cycles",
        NAMES[k],
        reset_values[k],
        controls[k],
        unknown_cycles[k]
    );
    if (errors == 0 && sb.errors == 0) begin
      $display("PASS reset_from_x");
    end else begin
      $display("FAIL reset_from_x: %0d outputs unknown, %0d environment errors", errors, sb.errors);
      $error("FAIL reset_from_x");
    end
    $finish;
  end

endmodule
