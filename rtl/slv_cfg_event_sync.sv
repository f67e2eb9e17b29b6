// =============================================================================
// slv_cfg_event_sync.sv : core event to pclk pulse, four-phase
// =============================================================================

module slv_cfg_event_sync (
    input  logic clk,
    input  logic rst_n,
    input  logic clk_cross_rst_n,
    input  logic pclk,
    input  logic presetn,
    input  logic pclk_cross_rst_n,
    input  logic core_event,
    output logic regs_event
);

  // ---------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------
  // Events that arrive while a handshake is in flight merge into one pending
  // request, because the status bit behind the crossing is sticky. A toggle
  // crossing is not used, since a reset of either side alone would make its
  // toggle look like a new event. The pending flag survives an APB reset, so
  // an event raised by that reset is delivered once it ends.
  logic core_pending_q;
  logic core_ready;
  logic core_launch;
  logic core_done;
  logic core_regs_req;
  logic regs_core_ack;

  assign core_launch = (core_pending_q || core_event) && core_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_pending_q <= 1'b0;
    end else if (core_event || core_launch) begin
      core_pending_q <= core_event && !core_launch;
    end
  end

  slv_handshake_req u_req (
      .clk      (clk),
      .rst_n    (clk_cross_rst_n),
      .req_start(core_launch),
      .req_ready(core_ready),
      .req_done (core_done),
      .hs_req   (core_regs_req),
      .hs_ack   (regs_core_ack)
  );

  // ---------------------------------------------------------------------------
  // Register side
  // ---------------------------------------------------------------------------
  // The acknowledging half is held in reset by rst_n as well, so its pulse
  // can end at any time against pclk. The pulse loads IRQ_STATUS and irq,
  // so it passes a synchronizer reset by presetn alone, and both flops see
  // the same value at every edge.
  logic regs_hold;
  logic regs_event_new;

  slv_handshake_ack u_ack (
      .clk       (pclk),
      .rst_n     (pclk_cross_rst_n),
      .hs_req    (core_regs_req),
      .hs_ack    (regs_core_ack),
      .ack_new   (regs_event_new),
      .ack_hold  (regs_hold),
      .ack_answer(1'b1)
  );

  slv_sync_bit u_event_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .async_in(regs_event_new),
      .sync_out(regs_event)
  );

  logic unused_status;

  assign unused_status = ^{core_done, regs_hold};

endmodule
