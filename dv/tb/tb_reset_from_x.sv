// =============================================================================
// tb_reset_from_x.sv : control outputs known after reset from unknown state
// =============================================================================

module tb_reset_from_x;

  import slv_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int PCLK_HALF = 17;
  localparam int RESET_CYCLES = 40;
  localparam int RUN_CYCLES = 2000;
  localparam int LINE_CYCLES = 349;

  // ---------------------------------------------------------------------------
  // Clocks, resets and idle inputs
  // ---------------------------------------------------------------------------
  // Every flop and macro word of the block starts unknown. Only the ports
  // are driven, and the resets are held low from time zero.
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  always #(CLK_HALF) clk = !clk;
  always #(PCLK_HALF) pclk = !pclk;

  logic      [APB_ADDR_W-1:0] apb_paddr = '0;
  logic                       apb_psel = 1'b0;
  logic                       apb_penable = 1'b0;
  logic                       apb_pwrite = 1'b0;
  logic      [APB_DATA_W-1:0] apb_pwdata = '0;
  logic      [           3:0] apb_pstrb = '0;
  logic      [           2:0] apb_pprot = '0;
  logic      [APB_DATA_W-1:0] apb_prdata;
  logic                       apb_pready;
  logic                       apb_pslverr;
  logic                       irq;
  logic                       pose_valid = 1'b0;
  logic                       pose_ready;
  slv_pose_t                  pose_data = '0;
  logic                       disp_line_start = 1'b0;
  logic      [   COORD_W-1:0] disp_line_index = '0;
  logic      [  AXI_ID_W-1:0] axi_arid;
  logic      [    ADDR_W-1:0] axi_araddr;
  logic      [ AXI_LEN_W-1:0] axi_arlen;
  logic      [           2:0] axi_arsize;
  logic      [           1:0] axi_arburst;
  logic                       axi_arlock;
  logic      [           3:0] axi_arcache;
  logic      [           2:0] axi_arprot;
  logic      [           3:0] axi_arqos;
  logic                       axi_arvalid;
  logic                       axi_arready = 1'b0;
  logic      [  AXI_ID_W-1:0] axi_rid = '0;
  logic      [AXI_DATA_W-1:0] axi_rdata = '0;
  logic      [           1:0] axi_rresp = '0;
  logic                       axi_rlast = 1'b0;
  logic                       axi_rvalid = 1'b0;
  logic                       axi_rready;
  logic      [   TDATA_W-1:0] left_tdata;
  logic                       left_tvalid;
  logic                       left_tready = 1'b0;
  logic                       left_tuser;
  logic                       left_tlast;
  logic      [   TDATA_W-1:0] right_tdata;
  logic                       right_tvalid;
  logic                       right_tready = 1'b0;
  logic                       right_tuser;
  logic                       right_tlast;

  slv_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .apb_paddr      (apb_paddr),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .pose_valid     (pose_valid),
      .pose_ready     (pose_ready),
      .pose_data      (pose_data),
      .disp_line_start(disp_line_start),
      .disp_line_index(disp_line_index),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arlock     (axi_arlock),
      .axi_arcache    (axi_arcache),
      .axi_arprot     (axi_arprot),
      .axi_arqos      (axi_arqos),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .left_tdata     (left_tdata),
      .left_tvalid    (left_tvalid),
      .left_tready    (left_tready),
      .left_tuser     (left_tuser),
      .left_tlast     (left_tlast),
      .right_tdata    (right_tdata),
      .right_tvalid   (right_tvalid),
      .right_tready   (right_tready),
      .right_tuser    (right_tuser),
      .right_tlast    (right_tlast)
  );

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
    irq,
    apb_pslverr,
    apb_pready,
    right_tlast,
    right_tuser,
    right_tvalid,
    left_tlast,
    left_tuser,
    left_tvalid,
    axi_rready,
    axi_arvalid,
    pose_ready
  };

  int errors = 0;
  int unknown_cycles[OUTPUTS];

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
    // Both resets reach every flop within a few edges of their clocks
    repeat (RESET_CYCLES) @(negedge pclk);
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk) check_known("in reset");
    end

    @(negedge pclk) presetn = 1'b1;
    @(negedge clk) rst_n = 1'b1;

    // Idle ports, with line strobes so that the line logic runs
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      disp_line_start = (cycle % LINE_CYCLES == 0);
      disp_line_index = COORD_W'(cycle / LINE_CYCLES + 250);
      check_known("after reset");
    end

    for (int k = 0; k < OUTPUTS; k++)
    $display("FIGURE %-12s unknown for %0d cycles", NAMES[k], unknown_cycles[k]);
    if (errors == 0) begin
      $display("PASS reset_from_x");
    end else begin
      $display("FAIL reset_from_x: %0d outputs unknown", errors);
      $error("FAIL reset_from_x");
    end
    $finish;
  end

endmodule
