// =============================================================================
// slv_cfg_counters.sv : core event counters and their APB read
// =============================================================================

module slv_cfg_counters
  import slv_pkg::*;
#(
    parameter int unsigned INCREMENT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clk_cross_rst_n,
    input logic clk_apb_up,
    input logic pclk,
    input logic presetn,

    // Core side (clk)
    input logic [COUNTERS-1:0][INCREMENT_W-1:0] core_count_increment,

    // Register side (pclk)
    input  logic                 pclk_core_alive,
    input  logic                 regs_cdc_count_req,
    input  logic [          3:0] regs_cdc_count_index,
    output logic                 cdc_regs_count_ack,
    output logic [COUNTER_W-1:0] cdc_regs_count_value,
    output logic                 cdc_regs_core_ready
);

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_LAUNCH,
    READ_WAIT,
    READ_ANSWER,
    READ_DRAIN
  } read_state_e;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;

  for (genvar index = 0; index < COUNTERS; index++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[index] <= '0;
      end else if (core_count_increment[index] != '0) begin
        count_q[index] <= count_q[index] + COUNTER_W'(core_count_increment[index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Core side responder
  // ---------------------------------------------------------------------------
  logic                 pclk_fetch_req_q;
  logic [          3:0] pclk_fetch_index_q;
  logic                 core_regs_ack;
  logic                 core_ack_new;
  logic                 core_hold;
  logic                 core_fetch_sync;
  logic                 core_fetch_seen;
  logic                 core_fetch_armed_q;
  logic                 core_loaded_q;
  logic                 core_answer;
  logic [COUNTER_W-1:0] core_selected;
  logic [COUNTER_W-1:0] core_value_q;

  // The acknowledging half waits for the value, which is loaded under a
  // request seen through a synchronizer of its own. That synchronizer and the
  // alive level are cleared by rst_n alone, so the load never moves with an
  // APB reset between two clk edges.
  slv_handshake_ack u_ack (
      .clk       (clk),
      .rst_n     (clk_cross_rst_n),
      .hs_req    (pclk_fetch_req_q),
      .hs_ack    (core_regs_ack),
      .ack_new   (core_ack_new),
      .ack_hold  (core_hold),
      .ack_answer(core_loaded_q)
  );

  // Resets high, so a request still standing after a core reset is not
  // taken for a new one (see core_fetch_armed_q).
  slv_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_fetch_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pclk_fetch_req_q),
      .sync_out(core_fetch_sync)
  );

  // After a core reset the register side can still take the value under the
  // acknowledge from before the reset. A reload under the same request would
  // move the value in its sampling window, so no request is answered until
  // one has been seen low. The standing one is answered by the register side,
  // with that value or with zero once it sees the core down.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_fetch_armed_q <= 1'b0;
    end else if (!core_fetch_sync) begin
      core_fetch_armed_q <= 1'b1;
    end
  end

  assign core_fetch_seen = core_fetch_sync && clk_apb_up && core_fetch_armed_q;
  assign core_answer     = core_fetch_seen && !core_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_loaded_q <= 1'b0;
    end else begin
      core_loaded_q <= core_fetch_seen;
    end
  end

  // The index is registered a pclk cycle before the request rises and held
  // until the acknowledge has fallen, so the crossing data path has that
  // cycle and the two request synchronizer stages to settle.
  always_comb begin
    core_selected = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (pclk_fetch_index_q == 4'(index)) begin
        core_selected = count_q[index];
      end
    end
  end

  // Not reset, so the value acknowledged before a core reset stays valid
  always_ff @(posedge clk) begin
    if (core_answer) begin
      core_value_q <= core_selected;
    end
  end

  // ---------------------------------------------------------------------------
  // Register side requester
  // ---------------------------------------------------------------------------
  read_state_e                 state_q;
  read_state_e                 state_d;
  logic                        pclk_ack_sync;
  logic                        pclk_core_up;
  logic                        unused_hold;
  logic                        core_down;
  logic                        index_load;
  logic                        launch;
  logic                        answer_core;
  logic                        answer_zero;
  logic                        pclk_ack_q;
  logic        [COUNTER_W-1:0] pclk_value_q;

  // Resets high, so a register file fresh out of reset waits for an old
  // core acknowledge to fall before it raises a new request.
  slv_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .async_in(core_regs_ack),
      .sync_out(pclk_ack_sync)
  );

  // The core's alive level is cleared by rst_n at any time, so it is
  // synchronized here before any pclk flop uses it. Every requester flop then
  // sees the same core_down at each edge.
  slv_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_core_up_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .async_in(pclk_core_alive),
      .sync_out(pclk_core_up)
  );

  assign unused_hold         = core_hold || core_ack_new;
  assign core_down           = !pclk_core_up;
  assign cdc_regs_core_ready = pclk_core_up;

  always_comb begin
    state_d     = state_q;
    index_load  = 1'b0;
    launch      = 1'b0;
    answer_core = 1'b0;
    answer_zero = 1'b0;
    unique case (state_q)
      READ_IDLE: begin
        if (regs_cdc_count_req && core_down) begin
          answer_zero = 1'b1;
          state_d     = READ_ANSWER;
        end else if (regs_cdc_count_req && !pclk_ack_sync) begin
          index_load = 1'b1;
          state_d    = READ_LAUNCH;
        end
      end
      READ_LAUNCH: begin
        if (core_down) begin
          answer_zero = 1'b1;
          state_d     = READ_ANSWER;
        end else begin
          launch  = 1'b1;
          state_d = READ_WAIT;
        end
      end
      READ_WAIT: begin
        if (pclk_ack_sync) begin
          answer_core = 1'b1;
          state_d     = READ_ANSWER;
        end else if (core_down) begin
          answer_zero = 1'b1;
          state_d     = READ_ANSWER;
        end
      end
      READ_ANSWER: begin
        if (!regs_cdc_count_req) begin
          state_d = READ_DRAIN;
        end
      end
      READ_DRAIN: begin
        if (!pclk_ack_sync) begin
          state_d = READ_IDLE;
        end
      end
      default: state_d = READ_IDLE;
    endcase
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q <= READ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      pclk_fetch_req_q <= 1'b0;
    end else if (launch || answer_core || answer_zero) begin
      pclk_fetch_req_q <= launch;
    end
  end

  // Not reset, because the core can still load through the index for two clk
  // cycles after presetn falls.
  always_ff @(posedge pclk) begin
    if (index_load) begin
      pclk_fetch_index_q <= regs_cdc_count_index;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      pclk_value_q <= '0;
    end else if (answer_core || answer_zero) begin
      pclk_value_q <= answer_core ? core_value_q : '0;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      pclk_ack_q <= 1'b0;
    end else begin
      pclk_ack_q <= (state_d == READ_ANSWER);
    end
  end

  assign cdc_regs_count_ack   = pclk_ack_q;
  assign cdc_regs_count_value = pclk_ack_q ? pclk_value_q : '0;

endmodule
