// =============================================================================
// slv_handshake_req_check.sv : requester handshake assertions
// =============================================================================

module slv_handshake_req_check (
    input logic clk,
    input logic rst_n,
    input logic req_start,
    input logic req_ready,
    input logic req_done,
    input logic hs_req,
    input logic ack_sync
);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_start, req_ready, req_done, hs_req}
  ))
  else $error("%m: handshake control unknown");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) hs_req && !ack_sync |=> hs_req)
  else $error("%m: request dropped before its acknowledge");

  a_request_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) !hs_req ##1 hs_req |-> $past(!ack_sync))
  else $error("%m: request raised before the acknowledge fell");

  a_request_started :
  assert property (@(posedge clk) disable iff (!rst_n) !hs_req ##1 hs_req |-> $past(
      req_start && req_ready
  ))
  else $error("%m: request raised without a start");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) req_done |=> !req_done)
  else $error("%m: done held for more than one cycle");

endmodule

bind slv_handshake_req slv_handshake_req_check u_handshake_req_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_start(req_start),
    .req_ready(req_ready),
    .req_done (req_done),
    .hs_req   (hs_req),
    .ack_sync (ack_sync)
);
