// =============================================================================
// tb_slv_ram_past_end.sv : RAM reads beyond a depth that is not a power of two
// =============================================================================

module tb_slv_ram_past_end;

  parameter int unsigned WIDTH = 18;
  parameter int unsigned DEPTH = 40;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned SPAN = 1 << ADDR_W;
  localparam int unsigned ROUNDS = 4;

  logic              clk = 1'b0;
  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [ WIDTH-1:0] two_port_data;
  logic              single_en = 1'b0;
  logic              single_wr_en = 1'b0;
  logic [ADDR_W-1:0] single_addr = '0;
  logic [ WIDTH-1:0] single_data;

  always #5 clk = !clk;

  slv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_two_port (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(two_port_data)
  );

  slv_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_single_port (
      .clk    (clk),
      .en     (single_en),
      .wr_en  (single_wr_en),
      .addr   (single_addr),
      .wr_data(wr_data),
      .rd_data(single_data)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] model          [DEPTH];
  int unsigned             errors = 0;
  int unsigned             past_reads = 0;

  function automatic logic [WIDTH-1:0] expected_word(int unsigned address);
    return (address < DEPTH) ? model[address] : '0;
  endfunction

  task automatic check(string port, int unsigned address, logic [WIDTH-1:0] got);
    if (got !== expected_word(address)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t: %s read of %0d gave %h, expected %h", $time, port, address, got,
                 expected_word(address));
      end
    end
    if (address >= DEPTH) past_reads++;
  endtask

  // Fills the whole depth with ones where possible, so a wrapped read would show
  task automatic fill(int unsigned round);
    for (int unsigned address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      wr_en          = 1'b1;
      wr_addr        = ADDR_W'(address);
      wr_data        = (round == 0) ? '1 : WIDTH'($urandom);
      single_en      = 1'b1;
      single_wr_en   = 1'b1;
      single_addr    = ADDR_W'(address);
      model[address] = wr_data;
    end
    @(negedge clk);
    wr_en        = 1'b0;
    single_en    = 1'b0;
    single_wr_en = 1'b0;
  endtask

  // Every address of the port's range, past the depth included
  task automatic sweep();
    for (int unsigned address = 0; address < SPAN; address++) begin
      @(negedge clk);
      rd_en       = 1'b1;
      rd_addr     = ADDR_W'(address);
      single_en   = 1'b1;
      single_addr = ADDR_W'(address);
      @(negedge clk);
      rd_en     = 1'b0;
      single_en = 1'b0;
      check("two-port", address, two_port_data);
      check("single-port", address, single_data);
    end
  endtask

  initial begin
    repeat (2) @(negedge clk);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      fill(round);
      sweep();
    end

    if (past_reads != 2 * ROUNDS * (SPAN - DEPTH)) begin
      errors++;
      $display("ERROR: %0d reads past the depth, expected %0d", past_reads,
               2 * ROUNDS * (SPAN - DEPTH));
    end
    if (errors == 0) begin
      $display("PASS tb_slv_ram_past_end WIDTH=%0d DEPTH=%0d reads past the depth=%0d", WIDTH,
               DEPTH, past_reads);
    end else begin
      $display("FAIL tb_slv_ram_past_end: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
