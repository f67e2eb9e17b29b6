// =============================================================================
// slv_handshake_ack_check.sv : acknowledging handshake assertions
// =============================================================================

module slv_handshake_ack_check (
    input logic clk,
    input logic rst_n,
    input logic hs_ack,
    input logic ack_new,
    input logic ack_hold,
    input logic ack_answer,
    input logic req_sync
);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hs_ack, ack_new, ack_hold, ack_answer}
  ))
  else $error("%m: handshake control unknown");

  // Set at every edge and cleared by the reset, so a reset pulse that falls
  // between two edges is still seen at the second one
  logic edge_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_live_q <= 1'b0;
    end else begin
      edge_live_q <= 1'b1;
    end
  end

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hs_ack && req_sync |=> hs_ack || !edge_live_q)
  else $error("%m: acknowledge dropped while the request is high");

  a_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n) !hs_ack ##1 hs_ack |-> $past(
      req_sync && ack_answer
  ))
  else $error("%m: acknowledge raised without a request and an answer");

  a_ack_holds_data :
  assert property (@(posedge clk) disable iff (!rst_n) hs_ack |-> ack_hold)
  else $error("%m: acknowledge outside the hold window");

endmodule

bind slv_handshake_ack slv_handshake_ack_check u_handshake_ack_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .hs_ack    (hs_ack),
    .ack_new   (ack_new),
    .ack_hold  (ack_hold),
    .ack_answer(ack_answer),
    .req_sync  (req_sync)
);
