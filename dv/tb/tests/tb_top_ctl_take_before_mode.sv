// =============================================================================
// tb_top_ctl_take_before_mode.sv : immediate take before the display changes mode
// =============================================================================

module tb_top_ctl_take_before_mode #(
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
      .TEST_NAME      ("ctl_take_before_mode"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  // Lines of 162 core cycles at one slot a cycle. Both modes have a lead of
  // 4,603 cycles and 21 lines of blanking before slice 0's line, which cover
  // the take.
  localparam int WIDTH = 64;
  localparam int FIRST_HEIGHT = 128;
  localparam int FIRST_V_TOTAL = 178;
  localparam int HEIGHT = 32;
  localparam int V_TOTAL = 82;
  localparam int H_TOTAL = 162;
  localparam int LEAD_LINES = 29;
  localparam int LEAD_CYCLES = 95;
  localparam int POSE_WINDOW = 30;
  localparam int FIRST_LINE = 100;
  localparam int STOP_LINE = 10;
  localparam int TAKE_LINE = 2;
  localparam logic [29:0] BACKGROUND = 30'h0A41_2C8E;

  // ---------------------------------------------------------------------------
  // Beats of the frames not produced
  // ---------------------------------------------------------------------------
  // The sink's own monitor leaves TUSER and TLAST of the frame with the take
  // unchecked, because the copy changes inside it. Here the slots of that
  // frame are placed by the copy of their line, and every beat is timed
  // against the cycle in which the display asked for its slot.
  typedef struct {
    longint cycle;
    int     frame;
    int     row;
    int     col;
  } asked_t;

  asked_t               asked            [EYES] [$];
  longint               tick = 0;
  int                   watch_first = -1;
  int                   watch_last = -1;
  int                   take_frame = -1;
  int                   late_beats       [EYES];
  int                   early_beats      [EYES];
  asked_t               first_late       [EYES];
  asked_t               first_early      [EYES];
  int                   stray_user       [EYES];
  int                   stray_user_col   [EYES];
  int                   stray_user_row   [EYES];
  logic   [TDATA_W-1:0] stray_user_data  [EYES];

  initial begin
    foreach (stray_user[e]) begin
      late_beats[e]  = 0;
      early_beats[e] = 0;
      stray_user[e]  = 0;
    end
  end

  function automatic void check_beat(input int eye, input asked_t slot, input int lag,
                                     input logic user, input logic last,
                                     input logic [TDATA_W-1:0] data);
    bit blank;
    if (slot.frame < watch_first || slot.frame > watch_last) return;

    // Lines past the new copy's height are blanking to the stream
    blank = slot.frame == take_frame && slot.row >= HEIGHT;
    if ((slot.col == 0 || blank) && lag != 1) begin
      if (lag < 1) begin
        if (early_beats[eye] == 0) first_early[eye] = slot;
        early_beats[eye]++;
      end else begin
        if (late_beats[eye] == 0) first_late[eye] = slot;
        late_beats[eye]++;
      end
      sb.error($sformatf(
               "eye %0d frame %0d slot (%0d, %0d): beat %0d cycles after its TREADY, expected 1",
               eye,
               slot.frame,
               slot.col,
               slot.row,
               lag
               ), "beat of a frame not produced");
    end
    if (slot.frame != take_frame) return;
    if ((user === 1'b1) != (slot.row == 0 && slot.col == 0)) begin
      if (stray_user[eye] == 0) begin
        stray_user_col[eye]  = slot.col;
        stray_user_row[eye]  = slot.row;
        stray_user_data[eye] = data;
      end
      stray_user[eye]++;
      sb.error(
          $sformatf(
          "eye %0d frame %0d slot (%0d, %0d): TUSER %b", eye, slot.frame, slot.col, slot.row, user
          ));
    end
    if (slot.row < HEIGHT && (last === 1'b1) != (slot.col == WIDTH - 1))
      sb.error(
          $sformatf(
          "eye %0d frame %0d slot (%0d, %0d): TLAST %b", eye, slot.frame, slot.col, slot.row, last
          ));
  endfunction

  // Sampled at the falling edge, where the sinks' TREADY and the block's
  // outputs are settled for the next rising edge
  always @(negedge u_env.clk) begin
    logic valid[EYES];
    logic ready[EYES];
    logic user[EYES];
    logic last[EYES];
    logic [TDATA_W-1:0] data[EYES];
    asked_t slot;
    asked_t head;
    tick++;
    valid = '{u_env.left_tvalid, u_env.right_tvalid};
    ready = '{u_env.left_tready, u_env.right_tready};
    user  = '{u_env.left_tuser, u_env.right_tuser};
    last  = '{u_env.left_tlast, u_env.right_tlast};
    data  = '{u_env.left_tdata, u_env.right_tdata};
    for (int e = 0; e < EYES; e++) begin
      if (u_env.rst_n !== 1'b1) begin
        asked[e].delete();
        continue;
      end
      if (u_env.slot === 1'b1 && u_env.slot_active === 1'b1) begin
        slot.cycle = tick;
        slot.frame = u_env.slot_frame;
        slot.row   = int'(u_env.slot_row);
        slot.col   = int'(u_env.slot_col);
        if (slot.col == 0) asked[e].delete();
        asked[e].push_back(slot);
      end
      if (ready[e] === 1'b1 && valid[e] === 1'b1 && asked[e].size() != 0) begin
        head = asked[e].pop_front();
        check_beat(e, head, int'(tick - head.cycle), user[e], last[e], data[e]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    tb_layer_t back;
    tb_layer_t panel;
    int        frame;
    int        produced;

    // First mode, running
    u_env.reset_all();
    u_env.set_display(WIDTH, FIRST_HEIGHT, H_TOTAL, FIRST_V_TOTAL, LEAD_LINES, LEAD_CYCLES,
                      POSE_WINDOW);
    u_env.u_display.rate_num = 1;
    u_env.u_display.rate_den = 1;
    u_env.set_optics();
    u_env.set_background(BACKGROUND);
    back = u_env.quad(pose_facing(2.5, 0.0, 0.0, 0.0, 0.0, 0.0), 9.0, 9.0, 256, 256, 81);
    panel = u_env.quad(
        pose_facing(
            1.8, -4.0, 2.0, 10.0, 15.0, -5.0
        ),
        1.0,
        0.8,
        112,
        88,
        82,
        FMT_RGB10A2,
        1'b1,
        1'b1
    );
    u_env.write_layer(0, back);
    u_env.write_layer(1, panel);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start(FIRST_LINE);
    u_env.wait_line(0);
    frame = u_env.line_frame;
    if (sb.mode_of(frame) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d after the first take is not produced", frame));

    // Stopped for the whole next frame
    u_env.wait_line(STOP_LINE);
    u_env.enable(1'b0);
    u_env.wait_line(0);
    if (sb.mode_of(frame + 1) != MODE_IDLE)
      sb.error($sformatf("frame %0d after ENABLE fell is produced", frame + 1));
    watch_first = frame + 1;
    watch_last  = frame + 2;
    take_frame  = frame + 2;

    // New mode taken at once in line 2, the display following at its next
    // line 0. The grids stay, and their first two rows serve the new size.
    u_env.wait_line(0);
    u_env.wait_line(TAKE_LINE);
    u_env.width  = WIDTH;
    u_env.height = HEIGHT;
    u_env.u_apb.write(REG_DISPLAY_SIZE, {4'h0, 12'(HEIGHT), 4'h0, 12'(WIDTH)});
    u_env.u_apb.write(REG_V_TOTAL, 32'(V_TOTAL));
    u_env.commit();
    u_env.enable(1'b1);
    u_env.u_display.change_mode(WIDTH, HEIGHT, V_TOTAL);
    $display("FIGURE %0d x %0d to %0d x %0d, V_TOTAL %0d to %0d, ENABLE at line %0d of frame %0d",
             WIDTH, FIRST_HEIGHT, WIDTH, HEIGHT, FIRST_V_TOTAL, V_TOTAL, sb.display_line,
             sb.display_frame);
    if (sb.display_frame != take_frame || sb.display_line != TAKE_LINE)
      sb.error($sformatf(
               "ENABLE written at line %0d of frame %0d, not in line %0d of frame %0d",
               sb.display_line,
               sb.display_frame,
               TAKE_LINE,
               take_frame
               ));

    // The frame from the display's next line 0, then stopped
    produced = take_frame + 1;
    if (sb.mode_of(produced) != MODE_PRODUCED)
      sb.error($sformatf("frame %0d after the take is not expected to be produced", produced));
    u_env.wait_line(0);
    u_env.stop();

    sb.report_filled();
    for (int e = 0; e < EYES; e++) begin
      $display(
          "FIGURE eye %0d: %0d underflow cycles, %0d background slots, %0d beats early and %0d late in frames %0d to %0d",
          e, sb.underflow_cycles[e], sb.background_slots[e], early_beats[e], late_beats[e],
          watch_first, watch_last);
      if (early_beats[e] != 0)
        $display(
            "FIGURE eye %0d: first early beat in frame %0d at (%0d, %0d)",
            e,
            first_early[e].frame,
            first_early[e].col,
            first_early[e].row
        );
      if (late_beats[e] != 0)
        $display(
            "FIGURE eye %0d: first late beat in frame %0d at (%0d, %0d)",
            e,
            first_late[e].frame,
            first_late[e].col,
            first_late[e].row
        );
      if (stray_user[e] != 0)
        $display(
            "FIGURE eye %0d: %0d beats with a wrong TUSER in frame %0d, the first at (%0d, %0d) with 0x%08h",
            e,
            stray_user[e],
            take_frame,
            stray_user_col[e],
            stray_user_row[e],
            stray_user_data[e]
        );
      if (sb.underflow_cycles[e] != 0 || sb.background_slots[e] != 0)
        sb.error($sformatf("eye %0d filled slots with the background in a light scene", e));
    end
    u_env.expect_counter(COUNT_UNDERFLOW_LEFT, 0, 0);
    u_env.expect_counter(COUNT_UNDERFLOW_RIGHT, 0, 0);
    u_env.check_counters();
    sb.check_accuracy(2 * longint'(WIDTH) * (FIRST_HEIGHT + HEIGHT));
    u_env.finish();
  end

endmodule
