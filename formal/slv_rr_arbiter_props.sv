// =============================================================================
// slv_rr_arbiter_props.sv : proof harness of the round-robin arbiter
// =============================================================================

module slv_rr_arbiter_props #(
    parameter int unsigned N = 3
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         accept
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [N-1:0] grant;

  slv_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .accept (accept),
      .grant  (grant)
  );

  // ---------------------------------------------------------------------------
  // Reset and usage
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!accept || (grant != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [N-1:0] grant_low;

  assign grant_low = grant & (grant - N'(1));

  always_comb begin
    if (rst_n) begin
      a_grant_onehot : assert (grant_low == '0);
      a_grant_requested : assert ((grant & ~request) == '0);
      a_grant_given : assert ((request == '0) || (grant != '0));
    end
  end

  // Grants taken by others while a requester waits
  for (genvar requester = 0; requester < N; requester++) begin : g_requester
    logic [WAIT_W-1:0] passed_q;
    logic              served;

    assign served = accept && grant[requester];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!request[requester] || served) begin
        passed_q <= '0;
      end else if (accept && (passed_q != WAIT_W'(N))) begin
        passed_q <= passed_q + WAIT_W'(1);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_wait_bound : assert (passed_q <= WAIT_W'(N - 1));
      end
    end
  end

endmodule
