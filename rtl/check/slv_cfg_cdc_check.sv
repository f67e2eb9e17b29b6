// =============================================================================
// slv_cfg_cdc_check.sv : take, counter and crossing assertions
// =============================================================================

module slv_cfg_cdc_check
  import slv_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pclk,
    input logic                               presetn,
    input logic                               clk_cross_rst_n,
    input logic                               pclk_cross_rst_n,
    input logic                               take_req,
    input logic                               take_ack_sync,
    input logic                               take_ack,
    input logic                               take_hold,
    input logic                               apb_alive,
    input logic                               cdc_frame_enable,
    input logic                               cdc_regs_take_busy,
    input logic                               cdc_frame_take_done,
    input logic                               cdc_frame_take_valid,
    input logic [COUNTERS-1:0][COUNTER_W-1:0] count,
    input logic                               fetch_req,
    input logic                               fetch_ack_sync,
    input logic [         3:0]                fetch_index,
    input logic                               core_down,
    input logic                               count_ack,
    input logic                               count_hold,
    input logic                               count_armed,
    input logic                               regs_cdc_count_req,
    input logic                               cdc_regs_count_ack,
    input logic [IRQ_BITS-1:0]                event_req,
    input logic [IRQ_BITS-1:0]                event_ack,
    input logic [IRQ_BITS-1:0]                event_hold
);

  localparam int unsigned HOLD_CYCLES = 4;
  localparam int unsigned STEP_LIMIT = 15;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned ACK_LIMIT = SYNC_STAGES + 2;
  localparam int unsigned TAKE_ACK_LIMIT = ACK_LIMIT + SYNC_STAGES;
  localparam int unsigned ACK_WAIT_W = $clog2(TAKE_ACK_LIMIT + 2);

  // ---------------------------------------------------------------------------
  // Take handshake
  // ---------------------------------------------------------------------------
  a_take_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {take_req, cdc_frame_take_done, cdc_frame_take_valid}
  ))
  else $error("%m: take control unknown");

  // Acknowledge seen during the current request
  logic take_acked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_acked_q <= 1'b0;
    end else begin
      take_acked_q <= take_req && (take_acked_q || take_ack_sync);
    end
  end

  // An APB reset returns the take to idle, so the request may fall then
  a_take_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_req && !take_ack_sync && !take_acked_q && apb_alive |=> take_req)
  else $error("%m: take request dropped before its acknowledge");

  a_take_request_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) !take_req ##1 take_req |-> $past(
      !take_ack_sync
  ))
  else $error("%m: take request raised before the acknowledge fell");

  // A request that falls with the acknowledge still high, and no APB reset
  // seen, has seen it high for the capture cycle and the whole hold window.
  logic                 take_req_q;
  logic                 apb_alive_q;
  logic [HOLD_CYCLES:0] take_ack_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_req_q         <= 1'b0;
      apb_alive_q        <= 1'b0;
      take_ack_history_q <= '0;
    end else begin
      take_req_q         <= take_req;
      apb_alive_q        <= apb_alive;
      take_ack_history_q <= {take_ack_history_q[HOLD_CYCLES-1:0], take_ack_sync};
    end
  end

  a_take_hold_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_req_q && !take_req && take_ack_history_q[0] && apb_alive_q |-> &take_ack_history_q)
  else $error("%m: take released before the hold window");

  a_take_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_frame_take_done |=> !cdc_frame_take_done)
  else $error("%m: take done longer than one cycle");

  a_take_valid_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_frame_take_valid |-> cdc_frame_take_done)
  else $error("%m: take valid without done");

  // ENABLE and the take read one alive level, so ENABLE is never seen high
  // while the take counts the APB side as down
  a_enable_with_apb_up :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_frame_enable |-> apb_alive)
  else $error("%m: ENABLE high while the take counts the APB side as down");

  a_take_busy_covers_ack :
  assert property (@(posedge pclk) disable iff (!presetn) take_ack |-> cdc_regs_take_busy)
  else $error("%m: take acknowledged while COMMIT is not held");

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < COUNTERS; index++) begin : g_count
    a_count_never_falls :
    assert property (@(posedge clk) disable iff (!rst_n) COUNTER_W'(count[index] - $past(
        count[index]
    )) <= COUNTER_W'(STEP_LIMIT))
    else $error("%m: counter %0d decremented", index);
  end

  // ---------------------------------------------------------------------------
  // Counter read handshake
  // ---------------------------------------------------------------------------
  a_fetch_request_held :
  assert property (@(posedge pclk) disable iff (!presetn)
    fetch_req && !fetch_ack_sync && !core_down |=> fetch_req)
  else $error("%m: counter fetch dropped before its acknowledge");

  a_fetch_request_after_release :
  assert property (@(posedge pclk) disable iff (!presetn) !fetch_req ##1 fetch_req |-> $past(
      !fetch_ack_sync
  ))
  else $error("%m: counter fetch raised before the acknowledge fell");

  // The index settles for a pclk cycle before the request rises, and holds
  // until the synchronized acknowledge has fallen
  a_fetch_index_before_request :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(fetch_req) |-> $stable(fetch_index))
  else $error("%m: counter index launched with its request");

  a_fetch_index_held :
  assert property (@(posedge pclk) disable iff (!presetn) fetch_req || fetch_ack_sync |=> $stable(
      fetch_index
  ))
  else $error("%m: counter index changed before the acknowledge fell");

  a_count_ack_follows_request :
  assert property (@(posedge pclk) disable iff (!presetn)
    cdc_regs_count_ack |-> regs_cdc_count_req || $past(
      regs_cdc_count_req
  ))
  else $error("%m: counter acknowledge without a request");

  // ---------------------------------------------------------------------------
  // Crossing pairs
  // ---------------------------------------------------------------------------
  // Each acknowledging half, its hold included, is reset by either domain.
  // The requesters withdraw only once they see the other side down, so their
  // requests are left out. Unknown wires are let through, because a reset
  // held from time zero reaches the flops at their first edge.
  logic reset_wires;

  assign reset_wires = |{event_ack, event_hold, take_ack, take_hold, count_ack, count_hold};

  a_reset_idle :
  assert property (@(posedge clk) (!rst_n || !presetn) |-> (reset_wires !== 1'b1))
  else $error("%m: handshake wire or hold high during a reset");

  a_reset_idle_pclk :
  assert property (@(posedge pclk) (!rst_n || !presetn) |-> (reset_wires !== 1'b1))
  else $error("%m: handshake wire or hold high during a reset");

  // Acknowledging clock cycles spent with the request high and no acknowledge.
  // A request is answered at once, so the acknowledge follows the
  // synchronizer, the move to busy and the answer. The take's answer also
  // waits for TAKE_BUSY through its own synchronizer.
  logic [    IRQ_BITS:0][ACK_WAIT_W-1:0] pclk_wait_q;
  logic [    IRQ_BITS:0]                 pclk_req;
  logic [    IRQ_BITS:0]                 pclk_ack;
  logic [ACK_WAIT_W-1:0]                 count_wait_q;

  assign pclk_req = {take_req, event_req};
  assign pclk_ack = {take_ack, event_ack};

  for (genvar pair = 0; pair <= IRQ_BITS; pair++) begin : g_pclk_pair
    localparam int unsigned PAIR_LIMIT = (pair == IRQ_BITS) ? TAKE_ACK_LIMIT : ACK_LIMIT;

    always_ff @(posedge pclk or negedge pclk_cross_rst_n) begin
      if (!pclk_cross_rst_n) begin
        pclk_wait_q[pair] <= '0;
      end else if (!pclk_req[pair] || pclk_ack[pair]) begin
        pclk_wait_q[pair] <= '0;
      end else if (pclk_wait_q[pair] <= ACK_WAIT_W'(PAIR_LIMIT)) begin
        pclk_wait_q[pair] <= pclk_wait_q[pair] + ACK_WAIT_W'(1);
      end
    end

    a_ack_bound :
    assert property (@(posedge pclk) disable iff (!pclk_cross_rst_n)
        pclk_wait_q[pair] <= ACK_WAIT_W'(PAIR_LIMIT))
    else $error("%m: request %0d not acknowledged in %0d pclk cycles", pair, PAIR_LIMIT);
  end

  always_ff @(posedge clk or negedge clk_cross_rst_n) begin
    if (!clk_cross_rst_n) begin
      count_wait_q <= '0;
    end else if (!fetch_req || count_ack || !count_armed) begin
      count_wait_q <= '0;
    end else if (count_wait_q <= ACK_WAIT_W'(ACK_LIMIT)) begin
      count_wait_q <= count_wait_q + ACK_WAIT_W'(1);
    end
  end

  a_count_ack_bound :
  assert property (@(posedge clk) disable iff (!clk_cross_rst_n) count_wait_q <= ACK_WAIT_W'(ACK_LIMIT))
  else $error("%m: counter fetch not acknowledged in %0d cycles", ACK_LIMIT);

endmodule

bind slv_cfg_cdc slv_cfg_cdc_check u_cfg_cdc_check (
    .clk(clk),
    .rst_n(rst_n),
    .pclk(pclk),
    .presetn(presetn),
    .clk_cross_rst_n(clk_cross_rst_n),
    .pclk_cross_rst_n(pclk_cross_rst_n),
    .take_req(u_take.core_take_req_q),
    .take_ack_sync(u_take.core_ack_sync),
    .take_ack(u_take.pclk_take_ack),
    .take_hold(u_take.pclk_take_hold),
    .apb_alive(!u_take.apb_reset_seen),
    .cdc_frame_enable(cdc_frame_enable),
    .cdc_regs_take_busy(cdc_regs_take_busy),
    .cdc_frame_take_done(cdc_frame_take_done),
    .cdc_frame_take_valid(cdc_frame_take_valid),
    .count(u_counters.count_q),
    .fetch_req(u_counters.pclk_fetch_req_q),
    .fetch_ack_sync(u_counters.pclk_ack_sync),
    .fetch_index(u_counters.pclk_fetch_index_q),
    .core_down(u_counters.core_down),
    .count_ack(u_counters.core_regs_ack),
    .count_hold(u_counters.core_hold),
    .count_armed(u_counters.core_fetch_armed_q),
    .regs_cdc_count_req(regs_cdc_count_req),
    .cdc_regs_count_ack(cdc_regs_count_ack),
    .event_req({
      g_event[10].u_event_sync.core_regs_req,
      g_event[9].u_event_sync.core_regs_req,
      g_event[8].u_event_sync.core_regs_req,
      g_event[7].u_event_sync.core_regs_req,
      g_event[6].u_event_sync.core_regs_req,
      g_event[5].u_event_sync.core_regs_req,
      g_event[4].u_event_sync.core_regs_req,
      g_event[3].u_event_sync.core_regs_req,
      g_event[2].u_event_sync.core_regs_req,
      g_event[1].u_event_sync.core_regs_req,
      g_event[0].u_event_sync.core_regs_req
    }),
    .event_ack({
      g_event[10].u_event_sync.regs_core_ack,
      g_event[9].u_event_sync.regs_core_ack,
      g_event[8].u_event_sync.regs_core_ack,
      g_event[7].u_event_sync.regs_core_ack,
      g_event[6].u_event_sync.regs_core_ack,
      g_event[5].u_event_sync.regs_core_ack,
      g_event[4].u_event_sync.regs_core_ack,
      g_event[3].u_event_sync.regs_core_ack,
      g_event[2].u_event_sync.regs_core_ack,
      g_event[1].u_event_sync.regs_core_ack,
      g_event[0].u_event_sync.regs_core_ack
    }),
    .event_hold({
      g_event[10].u_event_sync.regs_hold,
      g_event[9].u_event_sync.regs_hold,
      g_event[8].u_event_sync.regs_hold,
      g_event[7].u_event_sync.regs_hold,
      g_event[6].u_event_sync.regs_hold,
      g_event[5].u_event_sync.regs_hold,
      g_event[4].u_event_sync.regs_hold,
      g_event[3].u_event_sync.regs_hold,
      g_event[2].u_event_sync.regs_hold,
      g_event[1].u_event_sync.regs_hold,
      g_event[0].u_event_sync.regs_hold
    })
);
