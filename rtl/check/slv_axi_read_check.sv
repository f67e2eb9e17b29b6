// =============================================================================
// slv_axi_read_check.sv : AXI read channel and routing assertions
// =============================================================================

module slv_axi_read_check
  import slv_pkg::*;
#(
    parameter int unsigned OUTSTANDING_W = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   REQUESTERS-1:0] unit_axi_req_valid,
    input logic [   REQUESTERS-1:0] axi_unit_req_ready,
    input logic [   REQUESTERS-1:0] queue_pop,
    input logic [   REQUESTERS-1:0] queue_empty,
    input logic [   REQUESTERS-1:0] axi_unit_beat_valid,
    input logic [     AXI_ID_W-1:0] axi_arid,
    input logic [       ADDR_W-1:0] axi_araddr,
    input logic [    AXI_LEN_W-1:0] axi_arlen,
    input logic [              2:0] axi_arsize,
    input logic [              1:0] axi_arburst,
    input logic [              3:0] axi_arcache,
    input logic                     axi_arvalid,
    input logic                     axi_arready,
    input logic                     axi_rready,
    input logic [OUTSTANDING_W-1:0] outstanding_q,
    input logic                     read_done,
    input logic                     beat_accept,
    input logic                     beat_stray,
    input logic                     axi_event_error,
    input logic                     axi_event_protocol
);

  // Address channel
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_arvalid && !axi_arready) |=> (axi_arvalid && $stable(
      {axi_arid, axi_araddr}
  )))
  else $error("%m: AR dropped or changed before ARREADY");

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> (axi_arlen == 8'd3) && (axi_arsize == 3'd5) && (axi_arburst == 2'b01) &&
                      (axi_arcache == 4'b0011) && (axi_araddr[LINE_OFFSET_W-1:0] == '0))
  else $error("%m: AR burst attributes wrong");

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({axi_arvalid, axi_rready}))
  else $error("%m: channel control unknown");

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding_q) <= READ_LIMIT)
  else $error("%m: %0d reads outstanding", outstanding_q);

  a_ar_id_used :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> (32'(axi_arid) < REQUESTERS))
  else $error("%m: ARID %0d names no requester", axi_arid);

  // Requesters
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_pop))
  else $error("%m: two requests loaded at once");

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & queue_empty) == '0)
  else $error("%m: load from an empty request queue");

  a_taken_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unit_axi_req_valid & axi_unit_req_ready) != '0 |=> (($past(
      unit_axi_req_valid & axi_unit_req_ready
  ) & queue_empty) == '0))
  else $error("%m: taken request not queued");

  // Read data channel
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_rready)
  else $error("%m: RREADY low out of reset");

  a_beat_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(axi_unit_beat_valid))
  else $error("%m: beat routed to two requesters");

  a_beat_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (beat_accept && !beat_stray) |=> (axi_unit_beat_valid != '0))
  else $error("%m: beat lost");

  a_stray_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_accept && beat_stray) |=> axi_event_protocol)
  else $error("%m: stray beat not flagged");

  a_error_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) axi_event_error |-> $past(read_done))
  else $error("%m: error event away from a last beat");

endmodule

bind slv_axi_read slv_axi_read_check #(
    .OUTSTANDING_W(OUTSTANDING_W)
) u_axi_read_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .unit_axi_req_valid (unit_axi_req_valid),
    .axi_unit_req_ready (axi_unit_req_ready),
    .queue_pop          (queue_pop),
    .queue_empty        (queue_empty),
    .axi_unit_beat_valid(axi_unit_beat_valid),
    .axi_arid           (axi_arid),
    .axi_araddr         (axi_araddr),
    .axi_arlen          (axi_arlen),
    .axi_arsize         (axi_arsize),
    .axi_arburst        (axi_arburst),
    .axi_arcache        (axi_arcache),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_rready         (axi_rready),
    .outstanding_q      (outstanding_q),
    .read_done          (read_done),
    .beat_accept        (beat_accept),
    .beat_stray         (beat_stray),
    .axi_event_error    (axi_event_error),
    .axi_event_protocol (axi_event_protocol)
);
