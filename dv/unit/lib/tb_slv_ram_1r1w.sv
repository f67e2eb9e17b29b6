// =============================================================================
// tb_slv_ram_1r1w.sv : random access test of the two-port RAM
// =============================================================================

module tb_slv_ram_1r1w;

  parameter int unsigned WIDTH = 24;
  parameter int unsigned DEPTH = 40;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CYCLES = 20000;

  logic              clk = 1'b0;
  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [ WIDTH-1:0] rd_data;

  always #5 clk = !clk;

  slv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Reference array and checks
  // ---------------------------------------------------------------------------
  // A read of the address written in the same cycle returns the old word.
  logic        [WIDTH-1:0] model               [DEPTH];
  bit                      written             [DEPTH];
  logic        [WIDTH-1:0] expected = '0;
  bit                      expect_known = 1'b0;
  int unsigned             errors = 0;
  int unsigned             reads = 0;

  always @(posedge clk) begin
    if (expect_known && (rd_data !== expected)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t: rd_data %h, expected %h", $time, rd_data, expected);
      end
    end
    if (rd_en) begin
      expect_known = written[rd_addr];
      expected     = model[rd_addr];
      reads++;
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      wr_en   = ($urandom_range(99) < 50);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = WIDTH'($urandom);
      rd_en   = ($urandom_range(99) < 60);
      rd_addr = ($urandom_range(99) < 20) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(negedge clk);

    if (errors == 0) begin
      $display("PASS tb_slv_ram_1r1w WIDTH=%0d DEPTH=%0d reads=%0d", WIDTH, DEPTH, reads);
    end else begin
      $display("FAIL tb_slv_ram_1r1w: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
