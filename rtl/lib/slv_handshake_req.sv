// =============================================================================
// slv_handshake_req.sv : requesting half of a four-phase crossing
// =============================================================================

module slv_handshake_req #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic req_start,
    output logic req_ready,
    output logic req_done,
    output logic hs_req,
    input  logic hs_ack
);

  // Bit 0 of the state drives the request straight from a flop
  typedef enum logic [1:0] {
    REQ_IDLE    = 2'b00,
    REQ_ACTIVE  = 2'b01,
    REQ_RELEASE = 2'b10
  } req_state_e;

  req_state_e state_q;
  req_state_e state_next;
  logic       ack_sync;

  // The synchronizer starts high, so after a reset no request is raised until
  // the other side's acknowledge has been seen low. A reset of this half must
  // also hold the acknowledging half in reset, because otherwise that half can
  // answer the withdrawn request late and the answer is taken for the next one.
  slv_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_sync_ack (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(hs_ack),
      .sync_out(ack_sync)
  );

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      REQ_IDLE: begin
        if (req_start) begin
          state_next = REQ_ACTIVE;
        end
      end
      REQ_ACTIVE: begin
        if (ack_sync) begin
          state_next = REQ_RELEASE;
        end
      end
      REQ_RELEASE: begin
        if (!ack_sync) begin
          state_next = REQ_IDLE;
        end
      end
      default: begin
        state_next = REQ_RELEASE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REQ_RELEASE;
    end else begin
      state_q <= state_next;
    end
  end

  assign hs_req    = state_q[0];
  assign req_ready = (state_q == REQ_IDLE);
  assign req_done  = (state_q == REQ_ACTIVE) && ack_sync;

endmodule
