// =============================================================================
// slv_handshake_props.sv : proof harness of the four-phase crossing
// =============================================================================

module slv_handshake_props #(
    parameter int unsigned STAGES       = 2,
    parameter int unsigned CLOCK_LIMIT  = 2,
    parameter int unsigned ANSWER_LIMIT = 2
) (
    input logic clk,
    input logic tick_req,
    input logic tick_ack,
    input logic rst_req_async_n,
    input logic rst_ack_async_n,
    input logic req_start,
    input logic ack_answer
);

  // Bounds in base cycles. A clock period takes at most 2 * CLOCK_LIMIT, a
  // level crosses in STAGES + 1 periods of the receiving clock, and the
  // acknowledger waits at most ANSWER_LIMIT for its answer.
  localparam int unsigned PERIOD = 2 * CLOCK_LIMIT;
  localparam int unsigned CROSS = (STAGES + 1) * PERIOD;
  localparam int unsigned ACK_LIMIT = CROSS + ANSWER_LIMIT + PERIOD;
  localparam int unsigned SETTLE_LIMIT = CROSS + ACK_LIMIT + 3 * CROSS;
  localparam int unsigned WAIT_W = $clog2(SETTLE_LIMIT + 2);
  localparam int unsigned TICK_W = $clog2(CLOCK_LIMIT + 1);

  // ---------------------------------------------------------------------------
  // Two clocks from the base clock
  // ---------------------------------------------------------------------------
  // Each clock toggles on a base edge of its own choosing, and at least once
  // every CLOCK_LIMIT base cycles, so the clocks run at any ratio up to that
  // bound with any phase.
  /* verilator lint_off PROCASSINIT */
  logic              clk_req_q = 1'b0;
  logic              clk_ack_q = 1'b0;
  logic [TICK_W-1:0] req_idle_q = '0;
  logic [TICK_W-1:0] ack_idle_q = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (tick_req) begin
      clk_req_q <= !clk_req_q;
    end
    if (tick_ack) begin
      clk_ack_q <= !clk_ack_q;
    end
    req_idle_q <= tick_req ? '0 : req_idle_q + TICK_W'(1);
    ack_idle_q <= tick_ack ? '0 : ack_idle_q + TICK_W'(1);
  end

  always_comb begin
    assume (tick_req || (req_idle_q < TICK_W'(CLOCK_LIMIT - 1)));
    assume (tick_ack || (ack_idle_q < TICK_W'(CLOCK_LIMIT - 1)));
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // Each domain reset is asserted on any base edge and released on its own
  // clock. As in the configuration crossing, each half is also held in reset
  // by a synchronizer that the other domain's reset clears at once.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  logic reset_req_q = 1'b1;
  logic reset_ack_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic domain_req_n;
  logic domain_ack_n;
  logic req_ack_alive;
  logic ack_req_alive;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_req_n;
  logic rst_ack_n;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    reset_req_q <= !rst_req_async_n;
    reset_ack_q <= !rst_ack_async_n;
  end

  always_ff @(posedge clk_req_q or posedge reset_req_q) begin
    if (reset_req_q) begin
      domain_req_n <= 1'b0;
    end else begin
      domain_req_n <= 1'b1;
    end
  end

  always_ff @(posedge clk_ack_q or posedge reset_ack_q) begin
    if (reset_ack_q) begin
      domain_ack_n <= 1'b0;
    end else begin
      domain_ack_n <= 1'b1;
    end
  end

  slv_sync_bit #(
      .STAGES(STAGES)
  ) u_req_ack_alive (
      .clk     (clk_req_q),
      .rst_n   (domain_ack_n),
      .async_in(1'b1),
      .sync_out(req_ack_alive)
  );

  slv_sync_bit #(
      .STAGES(STAGES)
  ) u_ack_req_alive (
      .clk     (clk_ack_q),
      .rst_n   (domain_req_n),
      .async_in(1'b1),
      .sync_out(ack_req_alive)
  );

  assign rst_req_n = domain_req_n && req_ack_alive;
  assign rst_ack_n = domain_ack_n && ack_req_alive;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic req_ready;
  logic hs_req;
  logic hs_ack;
  logic ack_hold;

  // Outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic req_done;
  logic ack_new;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_handshake_req #(
      .STAGES(STAGES)
  ) u_req (
      .clk      (clk_req_q),
      .rst_n    (rst_req_n),
      .req_start(req_start),
      .req_ready(req_ready),
      .req_done (req_done),
      .hs_req   (hs_req),
      .hs_ack   (hs_ack)
  );

  slv_handshake_ack #(
      .STAGES(STAGES)
  ) u_ack (
      .clk       (clk_ack_q),
      .rst_n     (rst_ack_n),
      .hs_req    (hs_req),
      .hs_ack    (hs_ack),
      .ack_new   (ack_new),
      .ack_hold  (ack_hold),
      .ack_answer(ack_answer)
  );

  // ---------------------------------------------------------------------------
  // Answer within a bound
  // ---------------------------------------------------------------------------
  logic [WAIT_W-1:0] answer_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_ack_n || !ack_hold || hs_ack) begin
      answer_wait_q <= '0;
    end else if (answer_wait_q != WAIT_W'(ANSWER_LIMIT)) begin
      answer_wait_q <= answer_wait_q + WAIT_W'(1);
    end
  end

  always_comb begin
    if (answer_wait_q == WAIT_W'(ANSWER_LIMIT)) begin
      assume (ack_answer);
    end
  end

  // ---------------------------------------------------------------------------
  // Wire history and waits, in base cycles
  // ---------------------------------------------------------------------------
  logic              hs_req_q;
  logic [WAIT_W-1:0] ack_wait_q;
  logic [WAIT_W-1:0] quiet_q;
  logic              resets_off;

  assign resets_off = rst_req_n && rst_ack_n;

  always_ff @(posedge clk) begin
    hs_req_q <= hs_req;
    if (!resets_off || !hs_req || hs_ack) begin
      ack_wait_q <= '0;
    end else if (ack_wait_q != WAIT_W'(ACK_LIMIT + 1)) begin
      ack_wait_q <= ack_wait_q + WAIT_W'(1);
    end
    if (!resets_off || req_start) begin
      quiet_q <= '0;
    end else if (quiet_q != WAIT_W'(SETTLE_LIMIT + 1)) begin
      quiet_q <= quiet_q + WAIT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_q) begin

      // Four-phase order on the wires
      a_request_after_release : assert (hs_req_q || !hs_req || !hs_ack);
      if (reset_req_q || reset_ack_q) begin
        a_reset_idle : assert (!hs_req && !hs_ack && !ack_hold);
      end

      // Progress
      a_ack_bound : assert (ack_wait_q <= WAIT_W'(ACK_LIMIT));
      if (resets_off && (quiet_q == WAIT_W'(SETTLE_LIMIT + 1))) begin
        a_settle_req : assert (!hs_req && req_ready);
        a_settle_ack : assert (!hs_ack && !ack_hold);
      end
    end
  end

endmodule
