// =============================================================================
// tb_top_take_discard.sv : APB reset during a take discards the copy
// =============================================================================

module tb_top_take_discard #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("take_discard"),
      .WATCHDOG_CYCLES(900_000)
  ) u_env ();

  // Half-height display with nine lines of blanking after the lead, which
  // still gives the take its 3,000 cycles
  localparam int HEIGHT = 128;
  localparam int V_TOTAL = 148;

  // A STATUS read samples TAKE_BUSY one and a half pclk cycles after it starts
  localparam int SAMPLE_DELAY = 5;

  localparam int ATTEMPTS = 5;

  tb_layer_t panel;
  int        first;
  int        last;
  int        discarded = 0;
  int        completed = 0;

  task automatic configure();
    u_env.set_display(256, HEIGHT, 288, V_TOTAL);
    u_env.set_optics();
    u_env.set_background(30'h0222_0111);
    u_env.write_layer(MAX_LAYERS - 2, panel);
    u_env.commit();
  endtask

  task automatic check_discard_irq();
    logic [31:0] value;
    u_env.u_apb.read(REG_IRQ_STATUS, value);
    $display("FIGURE IRQ_STATUS 0x%03h after the APB reset", value);
    if (!value[IRQ_TAKE_DISCARDED])
      sb.error($sformatf("IRQ_STATUS 0x%03h after an APB reset that cut a take", value));
    if (value[IRQ_FRAME]) sb.error("FRAME raised by a take that an APB reset cut");
    u_env.u_apb.write(REG_IRQ_STATUS, value);
  endtask

  // Programmed again once the engine has stopped, and enabled at line 20
  task automatic restart_engine();
    u_env.wait_line(20);
    configure();
    u_env.enable(1'b1);
    u_env.wait_frames(1);
  endtask

  initial begin
    int          frame;
    int          offset;
    logic [31:0] frames;
    logic [31:0] irq_status;

    u_env.reset_all();
    panel = u_env.quad(
        pose_facing(
            2.1, 4.0, 2.0, -20.0, 10.0, 8.0
        ),
        1.4,
        1.2,
        140,
        100,
        50,
        FMT_RGBA8_SRGB,
        1'b1,
        1'b0
    );
    configure();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start(HEIGHT - 8);
    u_env.wait_frames(1);
    u_env.measure_take(first, last);

    // Reset four cycles after the take point, before the acknowledge can
    // rise. The take has started, so its copy is discarded. The reset lasts
    // until line 0, where both streams ask for a slot in the first cycle
    // after it.
    if ($test$plusargs("early")) begin
      u_env.wait_after_take_point(4);
      frame = u_env.line_frame + 1;
      sb.discard_take(frame);
      u_env.apb_reset_then_access(4);
      u_env.read_counter(COUNT_FRAMES, frames);
      $display("FIGURE reset 4 cycles after the take point: FRAMES %0d of %0d", frames,
               sb.expect_frames);
      if (frames != sb.expect_frames)
        sb.error($sformatf(
                 "FRAMES %0d after a discarded take, expected %0d", frames, sb.expect_frames));
      check_discard_irq();
      discarded++;
      restart_engine();
    end

    // Resets from just after the take was seen busy towards its start, two
    // cycles earlier each time, until one lands while the captured copy
    // waits out its four cycles. A take that ends before the reset reaches
    // it gives a whole frame, which the specification also allows.
    for (int attempt = 0; attempt < ATTEMPTS && discarded == 0 && sb.errors == 0; attempt++) begin
      offset = first + SAMPLE_DELAY + 6 - 2 * attempt;
      u_env.wait_after_take_point(offset);
      frame = u_env.line_frame + 1;
      u_env.apb_reset_then_access(4, 1'b0);
      u_env.read_counter(COUNT_FRAMES, frames);
      u_env.u_apb.read(REG_IRQ_STATUS, irq_status);
      u_env.u_apb.write(REG_IRQ_STATUS, irq_status);
      $display("FIGURE reset %0d cycles after the take point: FRAMES %0d, IRQ_STATUS 0x%03h",
               offset, frames, irq_status);
      if (frames == sb.expect_frames && !irq_status[IRQ_TAKE_DISCARDED]) begin
        completed++;
        u_env.wait_frames(2);
      end else if (frames == sb.expect_frames - 1 && irq_status[IRQ_TAKE_DISCARDED]) begin
        discarded++;
        sb.discard_take(frame);
        if (irq_status[IRQ_FRAME]) sb.error("FRAME raised by a take that an APB reset cut");
        u_env.wait_frames(1);
      end else begin
        sb.error($sformatf(
                 "reset %0d cycles after the take point: FRAMES %0d of %0d, IRQ_STATUS 0x%03h, neither a whole take nor a discarded one",
                 offset,
                 frames,
                 sb.expect_frames,
                 irq_status
                 ));
        u_env.wait_frames(2);
      end
      restart_engine();
    end
    if (discarded == 0) sb.error($sformatf("none of %0d resets was discarded", ATTEMPTS));

    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * HEIGHT * (completed + 2));
    u_env.finish();
  end

endmodule
