// =============================================================================
// slv_regs_check.sv : APB slave and register file assertions
// =============================================================================

module slv_regs_check
  import slv_pkg::*;
(
    input logic                      pclk,
    input logic                      presetn,
    input logic     [APB_ADDR_W-1:0] apb_paddr,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic     [APB_DATA_W-1:0] apb_pwdata,
    input logic     [           3:0] apb_pstrb,
    input logic                      apb_pready,
    input logic                      apb_pslverr,
    input logic                      irq,
    input logic     [  IRQ_BITS-1:0] irq_status_q,
    input logic     [  IRQ_BITS-1:0] irq_enable_q,
    input slv_cfg_t                  regs_cdc_committed,
    input logic                      cdc_regs_take_busy,
    input logic                      commit_fire,
    input logic                      regs_cdc_count_req,
    input logic     [           3:0] regs_cdc_count_index,
    input logic                      cdc_regs_count_ack
);

  // ---------------------------------------------------------------------------
  // APB protocol
  // ---------------------------------------------------------------------------
  a_outputs_known :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown(
      {apb_pready, apb_pslverr, irq, regs_cdc_count_req}
  ))
  else $error("%m: APB or interrupt output unknown");

  a_wait_only_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) !apb_pready |-> apb_psel && apb_penable)
  else $error("%m: PREADY low outside an access phase");

  a_error_only_in_access :
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("%m: PSLVERR outside the completing access phase");

  a_access_after_setup :
  assert property (@(posedge pclk) disable iff (!presetn) apb_psel && apb_penable |-> $past(
      apb_psel
  ))
  else $error("%m: access phase without a setup phase");

  a_request_stable_while_waiting :
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_psel && apb_penable && !apb_pready
    |=> apb_psel && apb_penable && $stable(
      {apb_paddr, apb_pwrite}
  ))
  else $error("%m: request changed while the slave was waiting");

  // PWDATA and PSTRB are driven by the bridge in writes only
  a_write_data_stable_while_waiting :
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_psel && apb_penable && apb_pwrite && !apb_pready |=> $stable(
      {apb_pwdata, apb_pstrb}
  ))
  else $error("%m: write data changed while the slave was waiting");

  // ---------------------------------------------------------------------------
  // Commit and interrupt
  // ---------------------------------------------------------------------------
  a_commit_not_during_take :
  assert property (@(posedge pclk) disable iff (!presetn) commit_fire |-> !cdc_regs_take_busy)
  else $error("%m: committed copy written during a take");

  a_committed_frozen_during_take :
  assert property (@(posedge pclk) disable iff (!presetn)
    cdc_regs_take_busy ##1 cdc_regs_take_busy |-> $stable(
      regs_cdc_committed
  ))
  else $error("%m: committed copy changed while a take reads it");

  a_irq_level :
  assert property (@(posedge pclk) disable iff (!presetn) irq == |(irq_status_q & irq_enable_q))
  else $error("%m: interrupt output differs from its enabled status");

  // ---------------------------------------------------------------------------
  // Counter read handshake
  // ---------------------------------------------------------------------------
  a_count_request_held :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_cdc_count_req && !cdc_regs_count_ack |=> regs_cdc_count_req)
  else $error("%m: counter request dropped before its acknowledge");

  a_count_request_after_release :
  assert property (@(posedge pclk) disable iff (!presetn)
    !regs_cdc_count_req ##1 regs_cdc_count_req |-> $past(
      !cdc_regs_count_ack
  ))
  else $error("%m: counter request raised before the acknowledge fell");

  a_count_index_stable :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_cdc_count_req ##1 regs_cdc_count_req |-> $stable(
      regs_cdc_count_index
  ))
  else $error("%m: counter index changed during a request");

endmodule

bind slv_regs slv_regs_check u_regs_check (
    .pclk                (pclk),
    .presetn             (presetn),
    .apb_paddr           (apb_paddr),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .irq                 (irq),
    .irq_status_q        (irq_status_q),
    .irq_enable_q        (irq_enable_q),
    .regs_cdc_committed  (regs_cdc_committed),
    .cdc_regs_take_busy  (cdc_regs_take_busy),
    .commit_fire         (commit_fire),
    .regs_cdc_count_req  (regs_cdc_count_req),
    .regs_cdc_count_index(regs_cdc_count_index),
    .cdc_regs_count_ack  (cdc_regs_count_ack)
);
