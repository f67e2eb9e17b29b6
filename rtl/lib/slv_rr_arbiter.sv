// =============================================================================
// slv_rr_arbiter.sv : round-robin arbiter with one-hot grant
// =============================================================================

module slv_rr_arbiter #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         accept,
    output logic [N-1:0] grant
);

  // Requesters above the last accepted one go first
  logic [N-1:0] priority_mask_q;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & priority_mask_q;
  assign masked_grant   = masked_request & (~masked_request + N'(1));
  assign plain_grant    = request & (~request + N'(1));
  assign grant          = (masked_request != '0) ? masked_grant : plain_grant;

  // A one-hot grant g leaves the mask ~((g << 1) - 1), which is empty for the top requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '0;
    end else if (accept && (grant != '0)) begin
      priority_mask_q <= ~((grant << 1) - N'(1));
    end
  end

endmodule
