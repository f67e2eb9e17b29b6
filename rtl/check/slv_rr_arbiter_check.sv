// =============================================================================
// slv_rr_arbiter_check.sv : grant assertions of the round-robin arbiter
// =============================================================================

module slv_rr_arbiter_check #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         accept,
    input logic [N-1:0] grant
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({request, accept}))
  else $error("%m: request or accept unknown");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("%m: grant %b not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("%m: grant %b to a requester that did not ask", grant);

  a_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0))
  else $error("%m: requests left without a grant");

  a_accept_granted :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (grant != '0))
  else $error("%m: accept without a grant");

  // Grants taken by others while a requester waits
  for (genvar requester = 0; requester < N; requester++) begin : g_requester
    logic [WAIT_W-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!request[requester] || (accept && grant[requester])) begin
        passed_q <= '0;
      end else if (accept && (passed_q != WAIT_W'(N))) begin
        passed_q <= passed_q + WAIT_W'(1);
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q <= WAIT_W'(N - 1))
    else $error("%m: requester %0d passed over %0d times", requester, $sampled(passed_q));
  end

endmodule

bind slv_rr_arbiter slv_rr_arbiter_check #(
    .N(N)
) u_rr_arbiter_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .accept (accept),
    .grant  (grant)
);
