// =============================================================================
// slv_cfg_take.sv : committed copy take into the core
// =============================================================================

module slv_cfg_take
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,
    input logic pclk_cross_rst_n,
    input logic clk_apb_up,

    // Register side (pclk)
    input  slv_cfg_t regs_cdc_committed,
    output logic     cdc_regs_take_busy,

    // Core side (clk)
    input  logic             cdc_frame_enable,
    input  logic             frame_cdc_take_req,
    output logic             cdc_frame_take_done,
    output logic             cdc_frame_take_valid,
    output slv_cfg_t         cdc_core_active,
    output slv_level_table_t cdc_core_levels,
    output logic             take_event_frame,
    output logic             take_event_discard
);

  // Four cycles of acknowledge, and three more for the APB alive level to
  // pass its synchronizer, so an APB reset that falls in the first four is
  // still seen before the copy is used
  localparam int unsigned HOLD_CYCLES = 7;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES);
  localparam logic [HOLD_W-1:0] HOLD_LAST = HOLD_W'(HOLD_CYCLES - 1);

  typedef enum logic [1:0] {
    TAKE_IDLE,
    TAKE_REQUEST,
    TAKE_HOLD,
    TAKE_LEVELS
  } take_state_e;

  // ---------------------------------------------------------------------------
  // Register side responder
  // ---------------------------------------------------------------------------
  // The responder is held in reset by rst_n as well, so its busy level can
  // fall at any time against pclk. TAKE_BUSY gates the load of the whole
  // committed copy and apb_pready, so it is taken through a synchronizer
  // reset by presetn alone. The acknowledge waits for the synchronized level,
  // so COMMIT is held for a full pclk cycle before the core is told to sample
  // the committed copy.
  logic core_take_req_q;
  logic pclk_take_ack;
  logic pclk_take_new;
  logic pclk_take_hold;

  slv_handshake_ack u_ack (
      .clk       (pclk),
      .rst_n     (pclk_cross_rst_n),
      .hs_req    (core_take_req_q),
      .hs_ack    (pclk_take_ack),
      .ack_new   (pclk_take_new),
      .ack_hold  (pclk_take_hold),
      .ack_answer(cdc_regs_take_busy)
  );

  slv_sync_bit u_busy_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .async_in(pclk_take_new || pclk_take_hold),
      .sync_out(cdc_regs_take_busy)
  );

  // ---------------------------------------------------------------------------
  // Core side requester
  // ---------------------------------------------------------------------------
  take_state_e              state_q;
  take_state_e              state_d;
  logic                     core_ack_sync;
  logic                     apb_reset_seen_q;
  logic                     apb_reset_seen;
  logic        [HOLD_W-1:0] hold_count_q;
  logic                     capture;
  logic                     levels_start;
  logic                     levels_done;
  logic                     discard;
  logic                     commit_active;

  // Resets high, so a core fresh out of reset waits for the old acknowledge
  // to fall before it raises a new request.
  slv_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pclk_take_ack),
      .sync_out(core_ack_sync)
  );

  // An APB reset clears ENABLE and writes the committed copy, but frame
  // control can still ask for a take that ENABLE caused before the reset,
  // from a take point waiting for the frame in production. Such a take is
  // discarded. The alive level comes synchronized on clk and ENABLE is gated
  // with it, so both change only on clk edges. ENABLE seen high after the
  // reset was written again since, and it clears the mark in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_reset_seen_q <= 1'b0;
    end else if (!clk_apb_up || cdc_frame_enable) begin
      apb_reset_seen_q <= !clk_apb_up;
    end
  end

  assign apb_reset_seen = !clk_apb_up || (apb_reset_seen_q && !cdc_frame_enable);

  always_comb begin
    state_d       = state_q;
    capture       = 1'b0;
    levels_start  = 1'b0;
    discard       = 1'b0;
    commit_active = 1'b0;
    unique case (state_q)
      TAKE_IDLE: begin
        if (frame_cdc_take_req && apb_reset_seen) begin
          discard = 1'b1;
        end else if (frame_cdc_take_req && !core_ack_sync) begin
          state_d = TAKE_REQUEST;
        end
      end
      // An APB reset is seen through its own synchronizer as well, because a
      // short one can come and go between two samples of the acknowledge.
      // One that comes before the capture is discarded too, because the
      // register side answers the standing request once its reset ends, with
      // the committed copy at its reset values.
      TAKE_REQUEST: begin
        if (apb_reset_seen) begin
          discard = 1'b1;
          state_d = TAKE_IDLE;
        end else if (core_ack_sync) begin
          capture = 1'b1;
          state_d = TAKE_HOLD;
        end
      end
      TAKE_HOLD: begin
        if (!core_ack_sync || apb_reset_seen) begin
          discard = 1'b1;
          state_d = TAKE_IDLE;
        end else if (hold_count_q == HOLD_LAST) begin
          levels_start = 1'b1;
          state_d      = TAKE_LEVELS;
        end
      end
      TAKE_LEVELS: begin
        if (levels_done) begin
          commit_active = 1'b1;
          state_d       = TAKE_IDLE;
        end
      end
      default: state_d = TAKE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TAKE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_take_req_q <= 1'b0;
    end else begin
      core_take_req_q <= (state_d == TAKE_REQUEST) || (state_d == TAKE_HOLD);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= '0;
    end else if (capture || (state_q == TAKE_HOLD)) begin
      hold_count_q <= capture ? '0 : hold_count_q + HOLD_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Captured copy
  // ---------------------------------------------------------------------------
  // The captured copy is a plain data register. It is written only from a
  // committed copy that the handshake holds still, and read only after the
  // hold window has confirmed it.
  slv_global_cfg_t                                 shadow_global_q;
  slv_layer_cfg_t  [MAX_LAYERS-1:0]                shadow_layer_q;
  logic            [MAX_LAYERS-1:0][TEX_DIM_W-1:0] shadow_width;
  logic            [MAX_LAYERS-1:0][TEX_DIM_W-1:0] shadow_height;

  always_ff @(posedge clk) begin
    if (capture) begin
      shadow_global_q <= regs_cdc_committed.general;
      shadow_layer_q  <= regs_cdc_committed.layer[MAX_LAYERS-1:0];
    end
  end

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_size
    assign shadow_width[layer]  = shadow_layer_q[layer].tex_width;
    assign shadow_height[layer] = shadow_layer_q[layer].tex_height;
  end

  slv_cfg_levels #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_levels (
      .clk               (clk),
      .rst_n             (rst_n),
      .take_levels_start (levels_start),
      .take_levels_width (shadow_width),
      .take_levels_height(shadow_height),
      .levels_take_done  (levels_done),
      .levels_core_table (cdc_core_levels)
  );

  // ---------------------------------------------------------------------------
  // Active copy
  // ---------------------------------------------------------------------------
  // The streams are framed by the active copy before the first take too, so
  // its global part leaves reset with the registers' reset values
  slv_global_cfg_t                  active_global_q;
  slv_layer_cfg_t  [MAX_LAYERS-1:0] active_layer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_global_q <= GLOBAL_CFG_RESET;
      active_layer_q  <= '0;
    end else if (commit_active) begin
      active_global_q <= shadow_global_q;
      active_layer_q  <= shadow_layer_q;
    end
  end

  always_comb begin
    cdc_core_active                       = '0;
    cdc_core_active.general               = active_global_q;
    cdc_core_active.layer[MAX_LAYERS-1:0] = active_layer_q;
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdc_frame_take_done  <= 1'b0;
      cdc_frame_take_valid <= 1'b0;
      take_event_frame     <= 1'b0;
      take_event_discard   <= 1'b0;
    end else begin
      cdc_frame_take_done  <= commit_active || discard;
      cdc_frame_take_valid <= commit_active;
      take_event_frame     <= commit_active;
      take_event_discard   <= discard;
    end
  end

endmodule
