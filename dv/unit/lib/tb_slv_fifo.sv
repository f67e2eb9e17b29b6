// =============================================================================
// tb_slv_fifo.sv : random traffic test of the synchronous FIFO
// =============================================================================

module tb_slv_fifo;

  parameter int unsigned WIDTH = 16;
  parameter int unsigned DEPTH = 8;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RAM_MIN_DEPTH = 16;
  localparam int unsigned PHASES = 10;
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned WATCHDOG = 40000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               push = 1'b0;
  logic [  WIDTH-1:0] push_data = '0;
  logic               pop = 1'b0;
  logic [  WIDTH-1:0] pop_data;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  always #5 clk = !clk;

  slv_fifo #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .RAM_MIN_DEPTH(RAM_MIN_DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // ---------------------------------------------------------------------------
  // Reference queue and checks
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] model                   [$];
  int unsigned             errors = 0;
  int unsigned             pops = 0;
  int unsigned             hidden_cycles = 0;
  int unsigned             push_percent = 50;
  int unsigned             pop_percent = 50;
  bit                      full_rate = 1'b0;
  int unsigned             stalls_at_full_rate = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (count !== COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (full !== (model.size() == DEPTH)) begin
        fail($sformatf("full %b with %0d entries", full, model.size()));
      end

      // Register storage shows data at once, the RAM head within two cycles
      if (DEPTH < RAM_MIN_DEPTH) begin
        if (empty !== (model.size() == 0)) begin
          fail($sformatf("empty %b with %0d entries", empty, model.size()));
        end
      end else begin
        if (!empty && (model.size() == 0)) begin
          fail("data shown while the FIFO holds nothing");
        end
        hidden_cycles = (empty && (model.size() != 0)) ? hidden_cycles + 1 : 0;
        if (hidden_cycles > 2) begin
          fail("entries held back from the head");
        end
      end

      if (full_rate && !(pop && !empty) && (model.size() != 0)) begin
        stalls_at_full_rate++;
      end

      if (pop && !empty) begin
        if (pop_data !== model[0]) begin
          fail($sformatf("pop_data %h, expected %h", pop_data, model[0]));
        end
        void'(model.pop_front());
        pops++;
      end
      if (push && !full) begin
        model.push_back(push_data);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    push      <= rst_n && !full && ($urandom_range(99) < push_percent);
    push_data <= WIDTH'($urandom);
    pop       <= rst_n && !empty && ($urandom_range(99) < pop_percent);
  end

  task automatic apply_reset();
    #($urandom_range(9, 1));
    rst_n = 1'b0;
    model.delete();
    repeat ($urandom_range(4, 1)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    apply_reset();
    for (int phase = 0; phase < PHASES; phase++) begin
      case (phase % 5)
        0: begin
          push_percent = 90;
          pop_percent  = 10;
        end
        1: begin
          push_percent = 10;
          pop_percent  = 90;
        end
        2: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        3: begin
          push_percent = 60;
          pop_percent  = 40;
        end
        default: begin
          push_percent = $urandom_range(100);
          pop_percent  = $urandom_range(100);
        end
      endcase

      // Full rate is measured once the first pop has been offered
      repeat (4) @(negedge clk);
      full_rate = (phase % 5 == 2);
      repeat (PHASE_CYCLES - 4) @(negedge clk);
      full_rate = 1'b0;

      if (phase == PHASES / 2) begin
        apply_reset();
      end
    end

    if (stalls_at_full_rate != 0) begin
      fail($sformatf("%0d pops missed at full rate", stalls_at_full_rate));
    end
    // A single entry cannot be pushed and popped in one cycle
    if (pops < PHASES * PHASE_CYCLES / ((DEPTH == 1) ? 8 : 4)) begin
      fail($sformatf("only %0d pops", pops));
    end
    if (errors == 0) begin
      $display("PASS tb_slv_fifo WIDTH=%0d DEPTH=%0d pops=%0d", WIDTH, DEPTH, pops);
    end else begin
      $display("FAIL tb_slv_fifo: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_slv_fifo: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
