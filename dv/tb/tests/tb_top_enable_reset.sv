// =============================================================================
// tb_top_enable_reset.sv : APB reset a few pclk cycles after ENABLE rises
// =============================================================================

module tb_top_enable_reset #(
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
      .TEST_NAME      ("enable_reset"),
      .WATCHDOG_CYCLES(1_200_000)
  ) u_env ();

  // Display of 119 lines of 58 core cycles at one slot a cycle
  localparam int WIDTH = 32;
  localparam int HEIGHT = 32;
  localparam int H_TOTAL = 58;
  localparam int V_TOTAL = 119;
  localparam int LEAD_LINES = 26;
  localparam int LEAD_CYCLES = 0;
  localparam int POSE_WINDOW = 400;

  localparam int BLANK_LINE = 100;
  localparam int ENABLE_LINE = 4;
  localparam int CORE_RESET_CYCLES = 8;
  localparam int RESET_PCLK = 2;

  // Long enough for the take's work, and over before slice 0's window of
  // the next frame opens near line 86
  localparam int TAKE_WAIT = 4000;


  tb_layer_t back;
  tb_layer_t panel;
  int        discarded = 0;
  int        not_taken = 0;
  int        completed = 0;

  // ---------------------------------------------------------------------------
  // Reads of addresses that software never gave
  // ---------------------------------------------------------------------------
  // Grids and textures lie between the left grid base and the end of the
  // last texture
  int        bad_reads = 0;

  always @(posedge u_env.clk) begin
    longint address;
    address = longint'(u_env.axi_araddr);
    if (u_env.rst_n === 1'b1 && u_env.axi_arvalid === 1'b1 && u_env.axi_arready === 1'b1
        && (address < longint'(u_env.GRID_BASE_LEFT) || address >= longint'(u_env.next_texture)))
    begin
      bad_reads++;
      sb.error($sformatf(
               "read of 0x%010h on ID %0d, outside the grids and textures that software gave",
               address,
               u_env.axi_arid
               ), "read outside the given areas");
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Grids at their non-zero bases, two layers at most over any pixel
  localparam logic [29:0] BACKGROUND = 30'h0123_4567;
  localparam logic [29:0] AFTER_RESET_BACKGROUND = 30'h0255_3311;

  task automatic configure(input logic [29:0] colour = BACKGROUND);
    u_env.set_display(WIDTH, HEIGHT, H_TOTAL, V_TOTAL, LEAD_LINES, LEAD_CYCLES, POSE_WINDOW);
    u_env.set_optics();
    u_env.set_background(colour);
    u_env.write_layer(0, back);
    u_env.write_layer(MAX_LAYERS - 1, panel);
    u_env.commit();
  endtask

  // ---------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------
  // A fresh core takes in blanking, produces the frame after next and stops.
  // Its active copy then frames the display at the display's own size, where
  // the reset copy would take it for 256 x 256. ENABLE then rises with the
  // configuration committed, and presetn falls the given number of pclk
  // cycles after the write completed, for RESET_PCLK cycles.
  task automatic run_case(input int delay);
    logic      [31:0] frames_before;
    logic      [31:0] frames_after;
    logic      [31:0] irq_status;
    slv_tb_cfg        active;
    int               bad_before;
    int               frame;
    bit               taken;
    int               errors_before;

    u_env.wait_line(BLANK_LINE);
    u_env.core_reset(CORE_RESET_CYCLES);
    errors_before = sb.errors;
    configure();
    u_env.enable(1'b1);
    u_env.wait_frames(2);
    u_env.stop();

    u_env.u_apb.write(REG_IRQ_STATUS, 32'h7FF);
    u_env.read_counter(COUNT_FRAMES, frames_before);
    active     = sb.timing;
    bad_before = bad_reads;
    frame      = u_env.line_frame + 1;
    u_env.enable(1'b1);
    repeat (delay - 1) @(negedge u_env.pclk);
    u_env.apb_reset(RESET_PCLK);
    u_env.first_apb_accesses(1'b0);

    repeat (TAKE_WAIT) @(negedge u_env.clk);
    u_env.read_counter(COUNT_FRAMES, frames_after);
    u_env.u_apb.read(REG_IRQ_STATUS, irq_status);
    u_env.u_apb.write(REG_IRQ_STATUS, irq_status);
    $display(
        "FIGURE presetn low %0d pclk cycles after ENABLE: FRAMES %0d to %0d, IRQ_STATUS 0x%03h, %0d reads outside the given areas",
        delay, frames_before, frames_after, irq_status, bad_reads - bad_before);

    // No take, a discarded one, or one that captured the configuration
    // software had committed before the reset
    taken = 1'b0;
    if (frames_after == frames_before) begin
      if (irq_status[IRQ_FRAME])
        sb.error($sformatf(
                 "reset %0d pclk cycles after ENABLE: FRAME raised, FRAMES unchanged", delay));
      if (irq_status[IRQ_TAKE_DISCARDED]) discarded++;
      else not_taken++;
      sb.discard_take(frame);
      sb.discard_take(frame + 1);
      sb.timing = active;
    end else if (frames_after == frames_before + 1 && !irq_status[IRQ_TAKE_DISCARDED]) begin
      completed++;
      taken = 1'b1;
    end else begin
      sb.error($sformatf(
               "reset %0d pclk cycles after ENABLE: FRAMES %0d to %0d, IRQ_STATUS 0x%03h",
               delay,
               frames_before,
               frames_after,
               irq_status
               ));
    end
    if (taken && bad_reads != bad_before)
      sb.error($sformatf(
               "reset %0d pclk cycles after ENABLE: a take completed and read %0d lines that software never gave",
               delay,
               bad_reads - bad_before
               ));

    // Committed again and enabled from low, the next frame is produced
    u_env.wait_line(0);
    if (taken) u_env.wait_line(0);
    u_env.wait_line(ENABLE_LINE);
    configure();
    u_env.enable(1'b0);
    u_env.enable(1'b1);
    u_env.wait_line(0);
    u_env.stop();
    u_env.check_counters();
    $display("FIGURE %0d errors from the core reset of the case of %0d pclk cycles",
             sb.errors - errors_before, delay);
  endtask

  // ---------------------------------------------------------------------------
  // APB reset after the take point
  // ---------------------------------------------------------------------------
  // Each case starts from a core reset at line H with ENABLE high, so the
  // take at its end gives the next frame. In that frame presetn falls the
  // given number of core cycles after the strobe of line H, where the frame
  // after it is taken. Software writes ENABLE again a few pclk cycles after
  // the release, and then the configuration with another background and a
  // COMMIT. Only a take that completed before the reset gives the next
  // frame. Otherwise the engine stops at that frame's slice 0 boundary with
  // ENABLE high and takes the new copy at once, which skips the frame, and
  // the take at its line H gives the frame after it. Software then commits
  // and writes ENABLE low and high before that take point.
  localparam int REENABLE_PCLK = 3;
  localparam int OUTCOME_WAIT = 600;

  int stall_line = -1;
  int stall_cycles = 0;

  task automatic run_take_point_case(input int delay);
    logic   [31:0] frames_before;
    logic   [31:0] frames_after;
    logic   [31:0] irq_status;
    int            bad_before;
    int            frame;
    int            errors_before;
    longint        reset_cycle;

    u_env.wait_line(BLANK_LINE);
    configure();
    u_env.enable(1'b0);
    u_env.enable(1'b1);
    u_env.wait_line(HEIGHT);
    u_env.core_reset(CORE_RESET_CYCLES);
    errors_before = sb.errors;

    // Reads held back from a line after slice 0's boundary, so the frame is
    // still being produced at line H and its take waits for the end of
    // production or the next line
    if (stall_line >= 0) begin
      u_env.wait_line(stall_line);
      u_env.u_mem.ar_pause_until = sb.cycle + stall_cycles;
    end
    u_env.wait_line(0);
    u_env.u_apb.write(REG_IRQ_STATUS, 32'h7FF);
    u_env.read_counter(COUNT_FRAMES, frames_before);
    bad_before = bad_reads;

    u_env.wait_after_take_point(delay);
    frame = u_env.line_frame + 1;
    reset_cycle = sb.cycle;
    u_env.apb_reset(RESET_PCLK);
    repeat (REENABLE_PCLK) @(negedge u_env.pclk);
    u_env.enable(1'b1);
    $display(
        "FIGURE take point at cycle %0d, presetn low from the pclk edge after %0d, ENABLE again by %0d",
        reset_cycle - delay, reset_cycle, sb.cycle);
    configure(AFTER_RESET_BACKGROUND);

    // Outcome, known before the next frame's slice 0 window opens
    repeat (OUTCOME_WAIT) @(negedge u_env.clk);
    u_env.read_counter(COUNT_FRAMES, frames_after);
    u_env.u_apb.read(REG_IRQ_STATUS, irq_status);
    u_env.u_apb.write(REG_IRQ_STATUS, irq_status);
    $display(
        "FIGURE presetn low %0d cycles after the take point: FRAMES %0d to %0d, IRQ_STATUS 0x%03h",
        delay, frames_before, frames_after, irq_status);
    if (frames_after == frames_before + 1 && !irq_status[IRQ_TAKE_DISCARDED]) begin
      completed++;
    end else if (frames_after == frames_before + 1) begin
      sb.error($sformatf(
               "reset %0d cycles after the take point: FRAMES counted a take and TAKE_DISCARDED raised",
               delay
               ));
    end else if (frames_after == frames_before) begin
      if (irq_status[IRQ_FRAME])
        sb.error($sformatf(
                 "reset %0d cycles after the take point: FRAME raised, FRAMES unchanged", delay));
      if (irq_status[IRQ_TAKE_DISCARDED]) discarded++;
      else not_taken++;
      sb.discard_take(frame);
    end else begin
      sb.error($sformatf(
               "reset %0d cycles after the take point: FRAMES %0d to %0d, IRQ_STATUS 0x%03h",
               delay,
               frames_before,
               frames_after,
               irq_status
               ));
    end

    // Committed and enabled from low before the take point of the next frame,
    // which the frame after it comes from in either case
    u_env.wait_line(0);
    u_env.wait_line(ENABLE_LINE);
    configure();
    u_env.enable(1'b0);
    u_env.enable(1'b1);
    u_env.wait_line(0);
    u_env.stop();
    u_env.check_counters();
    if (bad_reads != bad_before)
      sb.error($sformatf(
               "reset %0d cycles after the take point: %0d reads outside the given areas",
               delay,
               bad_reads - bad_before
               ));
    $display("FIGURE %0d errors from the APB reset %0d cycles after the take point",
             sb.errors - errors_before, delay);
  endtask

  initial begin
    int first_delay;
    int last_delay;
    int delay_step;
    int cases;

    if (!$value$plusargs("first_delay=%d", first_delay)) first_delay = 1;
    if (!$value$plusargs("last_delay=%d", last_delay)) last_delay = 8;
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
    configure();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.u_display.start(BLANK_LINE - 10);
    u_env.u_pose.active = 1'b1;

    if ($test$plusargs("take_point")) begin
      if (!$value$plusargs("delay_step=%d", delay_step)) delay_step = 5;
      void'($value$plusargs("stall_line=%d", stall_line));
      void'($value$plusargs("stall_cycles=%d", stall_cycles));
      cases = 0;
      for (int delay = first_delay; delay <= last_delay; delay += delay_step) begin
        run_take_point_case(delay);
        cases++;
      end
      $display("FIGURE %0d takes discarded, %0d not begun, %0d completed before the reset",
               discarded, not_taken, completed);
      // The stalled frames' slots are mostly filled with the background
      sb.check_accuracy(2 * ((stall_line >= 0 ? 1 : 2) * cases + completed) * WIDTH * HEIGHT);
    end else begin
      for (int delay = first_delay; delay <= last_delay; delay++) run_case(delay);
      $display("FIGURE %0d takes discarded, %0d not begun, %0d completed before the reset",
               discarded, not_taken, completed);
      sb.check_accuracy(2 * (2 * (last_delay - first_delay + 1) + completed) * WIDTH * HEIGHT);
    end
    u_env.finish();
  end

endmodule
