// =============================================================================
// slv_handshake_ack.sv : acknowledging half of a four-phase crossing
// =============================================================================

module slv_handshake_ack #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic hs_req,
    output logic hs_ack,
    output logic ack_new,
    output logic ack_hold,
    input  logic ack_answer
);

  // Bit 0 of the state drives the acknowledge straight from a flop
  typedef enum logic [1:0] {
    ACK_IDLE     = 2'b00,
    ACK_BUSY     = 2'b10,
    ACK_ANSWERED = 2'b01
  } ack_state_e;

  ack_state_e state_q;
  ack_state_e state_next;
  logic       req_sync;

  slv_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_req (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(hs_req),
      .sync_out(req_sync)
  );

  // A request withdrawn before the answer comes from a reset of the
  // requester, and is dropped without an acknowledge.
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ACK_IDLE: begin
        if (req_sync) begin
          state_next = ACK_BUSY;
        end
      end
      ACK_BUSY: begin
        if (!req_sync) begin
          state_next = ACK_IDLE;
        end else if (ack_answer) begin
          state_next = ACK_ANSWERED;
        end
      end
      ACK_ANSWERED: begin
        if (!req_sync) begin
          state_next = ACK_IDLE;
        end
      end
      default: begin
        state_next = ACK_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACK_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  assign hs_ack   = state_q[0];
  assign ack_new  = (state_q == ACK_IDLE) && req_sync;
  assign ack_hold = (state_q != ACK_IDLE);

endmodule
