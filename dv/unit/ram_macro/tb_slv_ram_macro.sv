// =============================================================================
// tb_slv_ram_macro.sv : macro-tiled RAM against a word model
// =============================================================================

module tb_slv_ram_macro #(
    parameter int unsigned WIDTH = 30,
    parameter int unsigned DEPTH = 5760,
    parameter int unsigned OPERATIONS = 20000
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;
  localparam int unsigned WATCHDOG_CYCLES = 4 * OPERATIONS + 100;
  localparam time HALF_PERIOD = 5ns;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic              clk;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  slv_ram_macro_1r1w #(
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
  // Word model
  // ---------------------------------------------------------------------------
  // A read returns the word from before a write to the same address in the
  // same cycle, and an address past the end reads as zero.
  logic        [WIDTH-1:0] model_word     [DEPTH];
  bit                      model_known    [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      expected_known;
  int unsigned             reads;
  int unsigned             checked;
  int unsigned             errors;

  initial begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      model_known[index] = 1'b0;
    end
    expected_known = 1'b0;
  end

  always @(posedge clk) begin
    if (rd_en) begin
      reads++;
      if (32'(rd_addr) >= DEPTH) begin
        expected       = '0;
        expected_known = 1'b1;
      end else begin
        expected       = model_word[rd_addr];
        expected_known = model_known[rd_addr];
      end
    end
    if (wr_en && 32'(wr_addr) < DEPTH) begin
      model_word[wr_addr]  = wr_data;
      model_known[wr_addr] = 1'b1;
    end
  end

  // Read data, also held while rd_en is low
  always @(negedge clk) begin
    if (expected_known) begin
      checked++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 10) begin
          $error("read data %h, expected %h", rd_data, expected);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] word;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      word[chunk*32+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // Mostly in range, with an address past the end now and then where the
  // address width allows one
  function automatic logic [ADDR_W-1:0] random_address(int unsigned window);
    if (($urandom() % 16) == 0) begin
      return ADDR_W'($urandom());
    end
    return ADDR_W'($urandom() % window);
  endfunction

  initial begin
    int unsigned window;
    void'($urandom(1));
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    reads   = 0;
    checked = 0;
    errors  = 0;

    // Fill every word once
    for (int unsigned index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(index);
      wr_data = random_word();
    end
    @(negedge clk);
    wr_en = 1'b0;

    // Random traffic, in a small window for address collisions half the time
    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      window  = (operation % 2000 < 1000) ? DEPTH : ((DEPTH < 4) ? DEPTH : 4);
      wr_en   = ($urandom() % 2) == 0;
      wr_addr = random_address(window);
      wr_data = random_word();
      rd_en   = ($urandom() % 3) != 0;
      rd_addr = random_address(window);
      @(negedge clk);
    end
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (3) @(negedge clk);

    if (errors == 0 && checked > OPERATIONS / 2) begin
      $display("PASS tb_slv_ram_macro %0d x %0d: %0d reads, %0d cycles checked", DEPTH, WIDTH,
               reads, checked);
    end else begin
      $display("FAIL tb_slv_ram_macro %0d x %0d: %0d errors, %0d cycles checked", DEPTH, WIDTH,
               errors, checked);
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (DEPTH + WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("FAIL tb_slv_ram_macro: watchdog");
    $finish;
  end

endmodule
