// =============================================================================
// tb_top_enable_after_reset.sv : ENABLE written again after an APB reset
// =============================================================================

module tb_top_enable_after_reset #(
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
      .TEST_NAME      ("enable_after_reset"),
      .WATCHDOG_CYCLES(400_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Display and case timing
  // ---------------------------------------------------------------------------
  // 32 x 32 pixels, 140 lines of 58 core cycles at one slot a cycle. A lead
  // of 40 lines covers the setup of 16 layers, and 68 lines from line H to
  // slice 0's boundary give the take its 3,000 cycles.
  localparam int WIDTH = 32;
  localparam int HEIGHT = 32;
  localparam int H_TOTAL = 58;
  localparam int V_TOTAL = 140;
  localparam int LEAD_LINES = 40;
  localparam int LEAD_CYCLES = 0;
  localparam int POSE_WINDOW = 400;

  localparam int RESET_DELAY = 13;
  localparam int RESET_PCLK = 3;
  localparam int WRITE_DELAY = 180;

  // Reads held back from just after slice 0's boundary to line 30, so the
  // frame is still in production at line H
  localparam int STALL_LINE = V_TOTAL - LEAD_LINES + 2;
  localparam int STALL_END_LINE = 30;

  localparam logic [29:0] BACKGROUND = 30'h0123_4567;
  localparam logic [29:0] AFTER_RESET_BACKGROUND = 30'h0255_3311;

  localparam int FRAME_CYCLES = V_TOTAL * H_TOTAL;

  tb_layer_t back;
  tb_layer_t panel;

  // ---------------------------------------------------------------------------
  // Activity after the reset
  // ---------------------------------------------------------------------------
  bit        after_reset = 1'b0;
  int        ready_cycles = 0;
  longint    first_ready = -1;

  always @(posedge u_env.clk) begin
    if (after_reset && u_env.pose_ready === 1'b1) begin
      if (first_ready < 0) first_ready = sb.cycle;
      ready_cycles++;
    end
  end

  task automatic configure(input logic [29:0] colour);
    u_env.set_display(WIDTH, HEIGHT, H_TOTAL, V_TOTAL, LEAD_LINES, LEAD_CYCLES, POSE_WINDOW);
    u_env.set_optics();
    u_env.set_background(colour);
    u_env.write_layer(0, back);
    u_env.write_layer(MAX_LAYERS - 1, panel);
    u_env.commit();
  endtask

  // ---------------------------------------------------------------------------
  // Expected resumption
  // ---------------------------------------------------------------------------
  // The engine stops at the next slice 0 boundary with ENABLE high and takes
  // the new copy at once. The frame of that boundary is skipped, and the take
  // at its line H gives the frame after it, so FRAMES has risen by two when
  // that frame starts.
  task automatic check_takes(input logic [31:0] frames_before, input longint reset_cycle);
    logic [31:0] frames;
    logic [31:0] irq_status;
    u_env.read_counter(COUNT_FRAMES, frames);
    u_env.u_apb.read(REG_IRQ_STATUS, irq_status);
    $display(
        "FIGURE at line %0d of the second frame after the reset: FRAMES %0d to %0d, IRQ_STATUS 0x%03h",
        sb.display_line, frames_before, frames, irq_status);
    if (frames != frames_before + 2)
      sb.error($sformatf(
               "FRAMES %0d to %0d within %0d cycles of the APB reset, expected a take at once at slice 0's boundary and one at the next line H",
               frames_before,
               frames,
               sb.cycle - reset_cycle
               ));
    if (!irq_status[IRQ_FRAME]) sb.error("FRAME not raised after ENABLE was written again");
  endtask

  // The frame of the take at line H, produced in full
  task automatic check_resumed(input longint reset_cycle, input longint grid_reads_before,
                               input longint pixels_before);
    longint grid_reads;
    longint pixels;
    grid_reads = u_env.u_mem.grid_reads - grid_reads_before;
    pixels     = sb.pixels_checked - pixels_before;
    $display(
        "FIGURE after the reset: pose_ready high %0d cycles from cycle %0d, %0d grid reads, %0d pixels checked",
        ready_cycles, first_ready, grid_reads, pixels);
    if (ready_cycles == 0)
      sb.error($sformatf(
               "pose_ready never high within %0d cycles of the APB reset", sb.cycle - reset_cycle));
    if (grid_reads == 0)
      sb.error($sformatf(
               "no grid row read within %0d cycles of the APB reset", sb.cycle - reset_cycle));
    if (pixels < 2 * WIDTH * HEIGHT)
      sb.error($sformatf(
               "%0d pixels checked after the APB reset, expected a produced frame of %0d",
               pixels,
               2 * WIDTH * HEIGHT
               ));
  endtask

  initial begin
    bit            stall;
    int            frame;
    logic   [31:0] frames_before;
    logic   [31:0] frames_after;
    logic   [31:0] irq_status;
    longint        reset_cycle;
    longint        release_cycle;
    longint        grid_reads_before;
    longint        pixels_before;

    stall = $test$plusargs("stall");
    u_env.reset_all();
    u_env.u_display.rate_num = 1;
    u_env.u_display.rate_den = 1;
    back = u_env.quad(pose_facing(3.0, 0.0, 0.0, 0.0, 0.0, 0.0), 12.0, 12.0, 128, 128, 81);
    panel = u_env.quad(
        pose_facing(
            1.8, 5.0, -3.0, 20.0, -10.0, 6.0
        ),
        1.1,
        0.9,
        100,
        80,
        82,
        FMT_RGBA8_SRGB,
        1'b1,
        1'b0
    );
    configure(BACKGROUND);
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;

    // Frames in production with ENABLE high
    u_env.u_display.start(HEIGHT + 2);
    u_env.u_pose.active = 1'b1;
    u_env.wait_line(HEIGHT + 4);
    u_env.enable(1'b1);
    u_env.wait_frames(1);
    if (stall) begin
      u_env.wait_line(STALL_LINE);
      u_env.u_mem.ar_pause_until = sb.cycle + (V_TOTAL - STALL_LINE + STALL_END_LINE) * H_TOTAL;
    end
    u_env.wait_line(0);
    u_env.u_apb.write(REG_IRQ_STATUS, 32'h7FF);
    u_env.read_counter(COUNT_FRAMES, frames_before);

    // presetn falls 13 cycles after the strobe of line H, and accesses follow
    // in the first pclk cycle after its release
    u_env.wait_after_take_point(RESET_DELAY);
    frame       = u_env.line_frame + 1;
    reset_cycle = sb.cycle;
    after_reset = 1'b1;
    u_env.apb_reset_then_access(RESET_PCLK, 1'b0);
    release_cycle = sb.cycle;
    grid_reads_before = u_env.u_mem.grid_reads;

    // Configuration, COMMIT and ENABLE while the engine still runs
    while (sb.cycle < reset_cycle + WRITE_DELAY) @(negedge u_env.clk);
    configure(AFTER_RESET_BACKGROUND);
    u_env.enable(1'b1);
    $display(
        "FIGURE presetn low at cycle %0d, %0d cycles after line %0d, released by %0d, ENABLE written by %0d at line %0d",
        reset_cycle, RESET_DELAY, HEIGHT, release_cycle, sb.cycle, sb.display_line);

    // The take of line H is discarded, or cancelled where it waited for the
    // frame in production, before slice 0's boundary
    u_env.read_counter(COUNT_FRAMES, frames_after);
    u_env.u_apb.read(REG_IRQ_STATUS, irq_status);
    u_env.u_apb.write(REG_IRQ_STATUS, irq_status);
    $display("FIGURE take of line %0d: FRAMES %0d to %0d, IRQ_STATUS 0x%03h, %s", HEIGHT,
             frames_before, frames_after, irq_status,
             irq_status[IRQ_TAKE_DISCARDED] ? "discarded" : "cancelled");
    if (frames_after != frames_before || irq_status[IRQ_FRAME])
      sb.error($sformatf(
               "take of line %0d not cut by the APB reset: FRAMES %0d to %0d, IRQ_STATUS 0x%03h",
               HEIGHT,
               frames_before,
               frames_after,
               irq_status
               ));
    if (sb.display_line >= V_TOTAL - LEAD_LINES)
      sb.error($sformatf("outcome read at line %0d, after slice 0's boundary", sb.display_line));
    sb.discard_take(frame);
    pixels_before = sb.pixels_checked;

    // Skipped frame, then the frame of the take at its line H
    u_env.wait_line(0);
    u_env.wait_line(0);
    check_takes(frames_before, reset_cycle);
    u_env.wait_line(0);
    check_resumed(reset_cycle, grid_reads_before, pixels_before);

    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(2 * (stall ? 3 : 4) * WIDTH * HEIGHT);
    u_env.finish();
  end

endmodule
