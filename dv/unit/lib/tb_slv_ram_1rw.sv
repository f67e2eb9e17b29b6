// =============================================================================
// tb_slv_ram_1rw.sv : random access test of the single-port RAM
// =============================================================================

module tb_slv_ram_1rw;

  parameter int unsigned WIDTH = 20;
  parameter int unsigned DEPTH = 24;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CYCLES = 20000;

  logic              clk = 1'b0;
  logic              en = 1'b0;
  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic [ WIDTH-1:0] rd_data;

  always #5 clk = !clk;

  slv_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Reference array and checks
  // ---------------------------------------------------------------------------
  // Read data holds its value through writes and idle cycles.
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
    if (en && wr_en) begin
      model[addr]   = wr_data;
      written[addr] = 1'b1;
    end else if (en) begin
      expect_known = written[addr];
      expected     = model[addr];
      reads++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      en      = ($urandom_range(99) < 70);
      wr_en   = ($urandom_range(99) < 45);
      addr    = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = WIDTH'($urandom);
    end
    @(negedge clk);
    en = 1'b0;
    repeat (2) @(negedge clk);

    if (errors == 0) begin
      $display("PASS tb_slv_ram_1rw WIDTH=%0d DEPTH=%0d reads=%0d", WIDTH, DEPTH, reads);
    end else begin
      $display("FAIL tb_slv_ram_1rw: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
