// =============================================================================
// slv_cfg_cdc.sv : configuration take, counters and event crossing
// =============================================================================

module slv_cfg_cdc
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic pclk,
    input logic presetn,
    input logic clk,
    input logic rst_n,

    // Register side (pclk)
    input  slv_cfg_t                 regs_cdc_committed,
    input  logic                     regs_cdc_enable,
    output logic                     cdc_regs_take_busy,
    input  logic                     regs_cdc_count_req,
    input  logic     [          3:0] regs_cdc_count_index,
    output logic                     cdc_regs_count_ack,
    output logic     [COUNTER_W-1:0] cdc_regs_count_value,
    output logic                     cdc_regs_core_ready,
    output logic                     cdc_regs_running,
    output logic     [ IRQ_BITS-1:0] cdc_regs_event,

    // Core side (clk)
    output logic             cdc_frame_enable,
    input  logic             frame_cdc_take_req,
    output logic             cdc_frame_take_done,
    output logic             cdc_frame_take_valid,
    input  logic             frame_cdc_running,
    output slv_cfg_t         cdc_core_active,
    output slv_level_table_t cdc_core_levels,
    input  slv_events_t      core_cdc_events
);

  localparam int unsigned INCREMENT_W = 4;

  // ---------------------------------------------------------------------------
  // Reset of the other side
  // ---------------------------------------------------------------------------
  // Each side keeps a reset synchronizer of the other side's reset. It falls
  // at once with that reset, however short, and holds the handshake halves on
  // this side in reset. A requester on the other side can then never take an
  // acknowledge that predates its own reset. The level falls at any time
  // against this side's clock, so it is used as a reset only, and it is
  // synchronized again before anything uses it as data.
  logic pclk_core_alive;
  logic clk_apb_alive;
  logic pclk_cross_rst_n;
  logic clk_cross_rst_n;

  slv_sync_bit u_core_alive_sync (
      .clk     (pclk),
      .rst_n   (rst_n),
      .async_in(1'b1),
      .sync_out(pclk_core_alive)
  );

  slv_sync_bit u_apb_alive_sync (
      .clk     (clk),
      .rst_n   (presetn),
      .async_in(1'b1),
      .sync_out(clk_apb_alive)
  );

  assign pclk_cross_rst_n = presetn && pclk_core_alive;
  assign clk_cross_rst_n  = rst_n && clk_apb_alive;

  // The alive level synchronized again for use as data. Its flops change only
  // on the clk edge, so the loads that it gates are never torn by presetn.
  logic clk_apb_up;

  slv_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_apb_up_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(clk_apb_alive),
      .sync_out(clk_apb_up)
  );

  // ---------------------------------------------------------------------------
  // Levels crossing into the core
  // ---------------------------------------------------------------------------
  // ENABLE is gated with the alive level that the take reads. clk_apb_alive
  // is low from the fall of presetn to the second clk edge after its release,
  // so clk_apb_up and ENABLE are low for at least one cycle at every APB
  // reset, however short. clk_apb_up rises again at the fourth edge after the
  // release at the earliest, when both ENABLE stages hold samples taken after
  // presetn fell, so an ENABLE written before the reset is never seen again.
  logic clk_enable_sync;

  slv_sync_bit u_enable_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(regs_cdc_enable),
      .sync_out(clk_enable_sync)
  );

  assign cdc_frame_enable = clk_enable_sync && clk_apb_up;

  // ---------------------------------------------------------------------------
  // Levels crossing into pclk
  // ---------------------------------------------------------------------------
  logic core_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_running_q <= 1'b0;
    end else begin
      core_running_q <= frame_cdc_running;
    end
  end

  slv_sync_bit u_running_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .async_in(core_running_q),
      .sync_out(cdc_regs_running)
  );

  // ---------------------------------------------------------------------------
  // Take
  // ---------------------------------------------------------------------------
  logic take_event_frame;
  logic take_event_discard;

  slv_cfg_take #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_take (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pclk                (pclk),
      .presetn             (presetn),
      .pclk_cross_rst_n    (pclk_cross_rst_n),
      .clk_apb_up          (clk_apb_up),
      .regs_cdc_committed  (regs_cdc_committed),
      .cdc_regs_take_busy  (cdc_regs_take_busy),
      .cdc_frame_enable    (cdc_frame_enable),
      .frame_cdc_take_req  (frame_cdc_take_req),
      .cdc_frame_take_done (cdc_frame_take_done),
      .cdc_frame_take_valid(cdc_frame_take_valid),
      .cdc_core_active     (cdc_core_active),
      .cdc_core_levels     (cdc_core_levels),
      .take_event_frame    (take_event_frame),
      .take_event_discard  (take_event_discard)
  );

  // ---------------------------------------------------------------------------
  // Core events
  // ---------------------------------------------------------------------------
  // The frame event of the core is not used, because a successful take is
  // seen here directly and counting both would count each frame twice.
  slv_events_t                                 events_q;
  logic        [COUNTERS-1:0][INCREMENT_W-1:0] count_increment;
  logic        [IRQ_BITS-1:0]                  core_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= core_cdc_events;
    end
  end

  logic unused_core_frame;

  assign unused_core_frame = events_q.frame;

  always_comb begin
    count_increment                        = '0;
    count_increment[COUNT_FRAMES]          = INCREMENT_W'(take_event_frame);
    count_increment[COUNT_LATE_POSES]      = INCREMENT_W'(events_q.late_pose);
    count_increment[COUNT_LATE_SLICES]     = INCREMENT_W'(events_q.late_slice);
    count_increment[COUNT_DROPS_LEFT]      = events_q.drops[0];
    count_increment[COUNT_DROPS_RIGHT]     = events_q.drops[1];
    count_increment[COUNT_UNDERFLOW_LEFT]  = INCREMENT_W'(events_q.underflow[0]);
    count_increment[COUNT_UNDERFLOW_RIGHT] = INCREMENT_W'(events_q.underflow[1]);
    count_increment[COUNT_AXI_ERRORS]      = INCREMENT_W'(events_q.axi_error);
    count_increment[COUNT_TIMING_ERRORS]   = INCREMENT_W'(events_q.timing_error);
    count_increment[COUNT_PROTOCOL_ERRORS] = INCREMENT_W'(events_q.protocol_error);
  end

  always_comb begin
    core_event                      = '0;
    core_event[IRQ_FRAME]           = take_event_frame;
    core_event[IRQ_LATE_POSE]       = events_q.late_pose;
    core_event[IRQ_LATE_SLICE]      = events_q.late_slice;
    core_event[IRQ_DROP_LEFT]       = events_q.drops[0] != '0;
    core_event[IRQ_DROP_RIGHT]      = events_q.drops[1] != '0;
    core_event[IRQ_UNDERFLOW_LEFT]  = events_q.underflow[0];
    core_event[IRQ_UNDERFLOW_RIGHT] = events_q.underflow[1];
    core_event[IRQ_AXI_ERROR]       = events_q.axi_error;
    core_event[IRQ_TIMING_ERROR]    = events_q.timing_error;
    core_event[IRQ_PROTOCOL_ERROR]  = events_q.protocol_error;
    core_event[IRQ_TAKE_DISCARDED]  = take_event_discard;
  end

  // ---------------------------------------------------------------------------
  // Counters and their read
  // ---------------------------------------------------------------------------
  slv_cfg_counters #(
      .INCREMENT_W(INCREMENT_W)
  ) u_counters (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clk_cross_rst_n     (clk_cross_rst_n),
      .clk_apb_up          (clk_apb_up),
      .pclk                (pclk),
      .presetn             (presetn),
      .core_count_increment(count_increment),
      .pclk_core_alive     (pclk_core_alive),
      .regs_cdc_count_req  (regs_cdc_count_req),
      .regs_cdc_count_index(regs_cdc_count_index),
      .cdc_regs_count_ack  (cdc_regs_count_ack),
      .cdc_regs_count_value(cdc_regs_count_value),
      .cdc_regs_core_ready (cdc_regs_core_ready)
  );

  // ---------------------------------------------------------------------------
  // Event pulses into pclk
  // ---------------------------------------------------------------------------
  for (genvar bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin : g_event
    slv_cfg_event_sync u_event_sync (
        .clk             (clk),
        .rst_n           (rst_n),
        .clk_apb_up      (clk_apb_up),
        .pclk            (pclk),
        .presetn         (presetn),
        .pclk_cross_rst_n(pclk_cross_rst_n),
        .core_event      (core_event[bit_index]),
        .regs_event      (cdc_regs_event[bit_index])
    );
  end

endmodule
