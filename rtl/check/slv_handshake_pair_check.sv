// =============================================================================
// slv_handshake_pair_check.sv : settling of a four-phase pair
// =============================================================================

module slv_handshake_pair_check #(
    parameter int unsigned STAGES = 2
) (
    input logic req_clk,
    input logic req_rst_n,
    input logic ack_clk,
    input logic ack_rst_n,
    input logic req_start,
    input logic req_ready,
    input logic hs_req,
    input logic hs_ack,
    input logic ack_hold
);

  // ---------------------------------------------------------------------------
  // Settling bound
  // ---------------------------------------------------------------------------
  // The proof counts base cycles, with a clock period of at most BASE_PERIOD
  // and an answer within ANSWER_LIMIT. Every event crossing answers at once.
  // Taking the slower clock's period as BASE_PERIOD, the bound is met once
  // both clocks have run SETTLE_CYCLES periods.
  localparam int unsigned CLOCK_LIMIT = 2;
  localparam int unsigned ANSWER_LIMIT = 2;
  localparam int unsigned BASE_PERIOD = 2 * CLOCK_LIMIT;
  localparam int unsigned BASE_CROSS = (STAGES + 1) * BASE_PERIOD;
  localparam int unsigned BASE_ACK_LIMIT = BASE_CROSS + ANSWER_LIMIT + BASE_PERIOD;
  localparam int unsigned BASE_SETTLE_LIMIT = BASE_CROSS + BASE_ACK_LIMIT + 3 * BASE_CROSS;
  localparam int unsigned SETTLE_CYCLES = (BASE_SETTLE_LIMIT + BASE_PERIOD) / BASE_PERIOD;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic pair_rst_n;

  assign pair_rst_n = req_rst_n && ack_rst_n;

  // ---------------------------------------------------------------------------
  // Requesting clock
  // ---------------------------------------------------------------------------
  // The first edge after a reset release only arms the count, so a count of
  // N always spans N whole periods.
  logic                       req_live_q;
  logic        [SETTLE_W-1:0] req_quiet_q;
  int unsigned                start_count_q;

  always_ff @(posedge req_clk or negedge pair_rst_n) begin
    if (!pair_rst_n) begin
      req_live_q    <= 1'b0;
      req_quiet_q   <= '0;
      start_count_q <= 0;
    end else begin
      req_live_q <= 1'b1;
      if (req_start) begin
        start_count_q <= start_count_q + 1;
      end
      if (req_start || !req_live_q) begin
        req_quiet_q <= '0;
      end else if (req_quiet_q != SETTLE_W'(SETTLE_CYCLES)) begin
        req_quiet_q <= req_quiet_q + SETTLE_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledging clock
  // ---------------------------------------------------------------------------
  // A start is seen here as a change of the start count, at the first edge
  // after it, so this count may lag by one period but never leads.
  logic                       ack_live_q;
  logic        [SETTLE_W-1:0] ack_quiet_q;
  int unsigned                start_seen_q;

  always_ff @(posedge ack_clk or negedge pair_rst_n) begin
    if (!pair_rst_n) begin
      ack_live_q   <= 1'b0;
      ack_quiet_q  <= '0;
      start_seen_q <= 0;
    end else begin
      ack_live_q   <= 1'b1;
      start_seen_q <= start_count_q;
      if ((start_count_q != start_seen_q) || !ack_live_q) begin
        ack_quiet_q <= '0;
      end else if (ack_quiet_q != SETTLE_W'(SETTLE_CYCLES)) begin
        ack_quiet_q <= ack_quiet_q + SETTLE_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Both halves idle once settled
  // ---------------------------------------------------------------------------
  logic settled;

  assign settled = (req_quiet_q == SETTLE_W'(SETTLE_CYCLES))
                && (ack_quiet_q == SETTLE_W'(SETTLE_CYCLES));

  a_settle_req :
  assert property (@(posedge req_clk) settled |-> !hs_req && req_ready)
  else $error("%m: requesting half busy %0d periods after its last start", SETTLE_CYCLES);

  a_settle_ack :
  assert property (@(posedge ack_clk) settled |-> !hs_ack && !ack_hold)
  else $error("%m: acknowledging half busy %0d periods after the last start", SETTLE_CYCLES);

endmodule

// Every event crossing of the configuration crossing is a proved pair
bind slv_cfg_event_sync slv_handshake_pair_check u_handshake_pair_check (
    .req_clk  (clk),
    .req_rst_n(core_req_rst_n),
    .ack_clk  (pclk),
    .ack_rst_n(pclk_cross_rst_n),
    .req_start(core_launch),
    .req_ready(core_ready),
    .hs_req   (core_regs_req),
    .hs_ack   (regs_core_ack),
    .ack_hold (regs_hold)
);
