// =============================================================================
// tb_slv_handshake.sv : four-phase crossing test with resets of each side
// =============================================================================

module tb_slv_handshake;

  parameter int unsigned A_HALF = 5;
  parameter int unsigned B_HALF = 7;

  localparam int unsigned STAGES = 2;
  localparam int unsigned EPOCHS = 60;
  localparam int unsigned EPOCH = 400;
  localparam int unsigned PROGRESS = 200;

  // Reply the acknowledging side computes from a request word
  function automatic logic [31:0] reply_of(input logic [31:0] word);
    return {word[15:0], word[31:16]} ^ 32'h5A3C_96E1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks, resets and DUT
  // ---------------------------------------------------------------------------
  logic a_clk = 1'b0;
  logic a_rst_n = 1'b0;
  logic b_clk = 1'b0;
  logic b_rst_n = 1'b0;
  logic req_start = 1'b0;
  logic req_ready;
  logic req_done;
  logic hs_req;
  logic hs_ack;
  logic ack_new;
  logic ack_hold;
  logic ack_answer = 1'b0;

  always #(A_HALF) a_clk = !a_clk;
  always #(B_HALF) b_clk = !b_clk;

  slv_handshake_req #(
      .STAGES(STAGES)
  ) u_req (
      .clk      (a_clk),
      .rst_n    (a_rst_n),
      .req_start(req_start),
      .req_ready(req_ready),
      .req_done (req_done),
      .hs_req   (hs_req),
      .hs_ack   (hs_ack)
  );

  slv_handshake_ack #(
      .STAGES(STAGES)
  ) u_ack (
      .clk       (b_clk),
      .rst_n     (b_rst_n),
      .hs_req    (hs_req),
      .hs_ack    (hs_ack),
      .ack_new   (ack_new),
      .ack_hold  (ack_hold),
      .ack_answer(ack_answer)
  );

  // ---------------------------------------------------------------------------
  // Requesting side
  // ---------------------------------------------------------------------------
  // The request word is held from the start until done, the reply is read at done.
  logic [31:0] a_word = '0;
  logic [31:0] b_reply = '0;
  int unsigned completed = 0;
  int unsigned errors = 0;
  int unsigned idle_cycles = 0;
  int unsigned progress_cycles = 0;

  always @(negedge a_clk) begin
    if (!a_rst_n) begin
      req_start = 1'b0;
    end else if (req_ready && !req_start && ($urandom_range(3) == 0)) begin
      a_word    = $urandom;
      req_start = 1'b1;
    end
  end

  always @(posedge a_clk) begin
    if (a_rst_n) begin
      if (req_start && req_ready) begin
        req_start <= 1'b0;
      end
      progress_cycles++;
      if (req_done) begin
        progress_cycles = 0;
        completed++;
        if (b_reply !== reply_of(a_word)) begin
          errors++;
          $display("ERROR %0t: reply %h for word %h, expected %h", $time, b_reply, a_word,
                   reply_of(a_word));
        end
      end
      if (progress_cycles > PROGRESS) begin
        errors++;
        progress_cycles = 0;
        $display("ERROR %0t: no transfer completed in %0d cycles", $time, PROGRESS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledging side
  // ---------------------------------------------------------------------------
  // Answers after a random delay, and drops a request that is withdrawn.
  logic        [31:0] b_word = '0;
  bit                 b_pending = 1'b0;
  int unsigned        b_delay = 0;

  always @(posedge b_clk) begin
    if (!b_rst_n) begin
      b_pending = 1'b0;
    end else begin
      if (ack_new) begin
        b_word    = a_word;
        b_pending = 1'b1;
        b_delay   = $urandom_range(4);
      end else if (b_pending && !ack_hold) begin
        b_pending = 1'b0;
      end else if (ack_answer) begin
        b_pending = 1'b0;
      end else if (b_pending && (b_delay != 0)) begin
        b_delay--;
      end
    end
  end

  always @(negedge b_clk) begin
    ack_answer = b_rst_n && b_pending && ack_hold && (b_delay == 0) && !ack_answer;
    if (ack_answer) begin
      b_reply = reply_of(b_word);
    end
  end

  // ---------------------------------------------------------------------------
  // Resets of either side, both, or neither
  // ---------------------------------------------------------------------------
  task automatic reset_side(input bit side_a, input bit side_b);
    int unsigned length;
    length = (3 + $urandom_range(8)) * 2 * ((A_HALF > B_HALF) ? A_HALF : B_HALF);
    #($urandom_range(2 * A_HALF));
    if (side_a) a_rst_n = 1'b0;
    if (side_b) b_rst_n = 1'b0;
    #(length);
    a_rst_n = 1'b1;
    b_rst_n = 1'b1;
    progress_cycles = 0;
  endtask

  initial begin
    reset_side(1'b1, 1'b1);
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      repeat (EPOCH) @(posedge a_clk);
      case ($urandom_range(
          3
      ))
        0: reset_side(1'b1, 1'b0);
        1: reset_side(1'b0, 1'b1);
        2: reset_side(1'b1, 1'b1);
        default: ;
      endcase
    end
    repeat (EPOCH) @(posedge a_clk);

    if (completed < EPOCHS * 10) begin
      errors++;
      $display("ERROR: only %0d transfers completed", completed);
    end
    if (errors == 0) begin
      $display("PASS tb_slv_handshake transfers=%0d", completed);
    end else begin
      $display("FAIL tb_slv_handshake: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
