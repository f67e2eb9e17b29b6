// =============================================================================
// tb_slv_stream_out.sv : slot-locked stream with display and producer models
// =============================================================================

module tb_slv_stream_out;

  import slv_pkg::*;

  parameter int unsigned MAX_WIDTH = 256;
  parameter int unsigned WIDTH = 64;
  parameter int unsigned HEIGHT = 32;
  parameter int unsigned SLOT_DELAY = 0;

  // Core cycles per display slot, in hundredths
  parameter int unsigned SLOT_PACE = 121;

  // Blanking lines of every frame, at least 2
  parameter int unsigned BLANK_LINES = 8;
  localparam int unsigned V_TOTAL = HEIGHT + BLANK_LINES;
  parameter int unsigned H_BLANK = 6 * WIDTH;
  localparam int unsigned LINE_CYCLES = (WIDTH * SLOT_PACE) / 100 + H_BLANK;

  // Without a long line blank the producer cannot win back a held pixel
  localparam int unsigned SINGLE_MOST = (H_BLANK >= 2 * WIDTH) ? 1 : 3 * WIDTH;
  localparam int unsigned TAKE_DELAY = 40;
  localparam int unsigned STOPPED_LATENESS = 4;
  localparam int unsigned PIPE_LATENCY = 24;
  localparam int unsigned WATCHDOG = 48 * V_TOTAL * LINE_CYCLES;
  localparam logic [PIXEL_W-1:0] BACKGROUND = '1;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  slv_global_cfg_t               cdc_eye_global;
  logic                          frame_eye_running = 1'b0;
  logic                          frame_eye_size_hold = 1'b0;
  logic                          frame_eye_frame_parity;
  logic                          disp_line_start = 1'b0;
  logic            [COORD_W-1:0] disp_line_index = '0;
  logic                          blend_out_valid = 1'b0;
  slv_pixel_tag_t                blend_out_tag = '0;
  logic            [PIXEL_W-1:0] blend_out_pixel = '0;
  logic                          fetch_out_head_valid = 1'b0;
  slv_pixel_tag_t                fetch_out_head_tag = '0;
  logic                          out_fetch_ready;
  slv_slot_t                     out_raygen_slot;
  slv_slot_t                     out_raygen_skip_slot;
  logic                          raygen_out_valid;
  logic            [TDATA_W-1:0] axis_tdata;
  logic                          axis_tvalid;
  logic                          axis_tready = 1'b0;
  logic                          axis_tuser;
  logic                          axis_tlast;
  logic                          out_event_underflow;

  always #5 clk = !clk;

  // Display size of the active copy, and the size the display shows. A
  // display mode of its own, where given, applies from the display's next
  // line 0, and otherwise the display follows the active copy.
  int active_width = WIDTH;
  int active_height = HEIGHT;
  int display_width = WIDTH;
  int display_height = HEIGHT;
  int display_mode_width = -1;
  int display_mode_height = -1;
  int next_height = -1;
  bit no_size_hold = $test$plusargs("no_size_hold");

  always_comb begin
    cdc_eye_global            = '0;
    cdc_eye_global.width      = COORD_W'(active_width);
    cdc_eye_global.height     = COORD_W'(active_height);
    cdc_eye_global.v_total    = COORD_W'(V_TOTAL);
    cdc_eye_global.background = BACKGROUND;
  end

  slv_stream_out #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cdc_eye_global        (cdc_eye_global),
      .frame_eye_running     (frame_eye_running),
      .frame_eye_size_hold   (frame_eye_size_hold),
      .frame_eye_frame_parity(frame_eye_frame_parity),
      .disp_line_start       (disp_line_start),
      .disp_line_index       (disp_line_index),
      .blend_out_valid       (blend_out_valid),
      .blend_out_tag         (blend_out_tag),
      .blend_out_pixel       (blend_out_pixel),
      .fetch_out_head_valid  (fetch_out_head_valid),
      .fetch_out_head_tag    (fetch_out_head_tag),
      .out_fetch_ready       (out_fetch_ready),
      .raygen_out_valid      (raygen_out_valid),
      .raygen_out_tag        (fetch_out_head_tag),
      .out_raygen_slot       (out_raygen_slot),
      .out_raygen_skip_slot  (out_raygen_skip_slot),
      .axis_tdata            (axis_tdata),
      .axis_tvalid           (axis_tvalid),
      .axis_tready           (axis_tready),
      .axis_tuser            (axis_tuser),
      .axis_tlast            (axis_tlast),
      .out_event_underflow   (out_event_underflow)
  );

  // The producer model has no ray generator, so each pixel counts as issued
  // when the head releases it. A row pair's flight is then the time its top
  // row takes to leave, which a stall lengthens.
  assign raygen_out_valid = fetch_out_head_valid && out_fetch_ready;

  // Cycles with the skip slot more than a row ahead of the next slot it was
  // formed from, two cycles earlier, counted per scenario
  int unsigned projected_cycles = 0;
  slv_slot_t slot_delayed[2];

  always @(posedge clk) begin
    if (rst_n && (out_raygen_skip_slot.frame == slot_delayed[1].frame) &&
        (out_raygen_skip_slot.row > slot_delayed[1].row + COORD_W'(1))) begin
      projected_cycles++;
    end
    slot_delayed[1] <= slot_delayed[0];
    slot_delayed[0] <= out_raygen_slot;
  end

  // Every pixel carries its own frame parity and position
  function automatic logic [PIXEL_W-1:0] pixel_value(input logic frame, input int row,
                                                     input int col);
    return {1'b0, frame, COORD_W'(row), COORD_W'(col), 4'h5};
  endfunction

  // ---------------------------------------------------------------------------
  // Checks and counters
  // ---------------------------------------------------------------------------
  int unsigned     errors = 0;
  bit              verbose = $test$plusargs("verbose");
  longint unsigned cycle = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Display model: line strobes, one TREADY slot at a time at 1.21 clocks a slot
  // ---------------------------------------------------------------------------
  int          display_line = 0;
  int          display_col = 0;
  bit          display_active = 1'b0;
  bit          display_frame_live = 1'b0;
  logic        display_frame_parity = 1'b0;
  bit          display_checked = 1'b0;
  int          line_restart_at = -1;
  int          line_cycle = 0;
  int unsigned slot_lateness = 0;
  int unsigned transfers = 0;
  int unsigned largest_lateness = 0;
  int unsigned overruns = 0;

  // Display faults: slots passed over without TREADY, or TREADY raised for
  // one cycle only, as by a display pipe that has not yet found line 0
  int          pass_line = -1;
  int          pass_col = -1;
  int          pass_count = 0;
  bit          lossy_after_reset = 1'b0;
  bit          display_lossy = 1'b0;
  bit          relock_expected = 1'b0;
  bit          relock_slot = 1'b0;
  int unsigned slots_lost = 0;
  int unsigned relocks = 0;

  // Display taller than the configured height: lines from HEIGHT on raise
  // TREADY as well, which the stream must answer with bare fillers
  int          extra_lines = 0;
  bit          extra_line_now = 1'b0;
  int unsigned extra_beats = 0;

  // Display still in a taller mode than the active copy after an immediate
  // take: lines from the copy's height on are blanking for the stream, and
  // each of their slots takes a bare filler one cycle after its TREADY.
  // A display that holds TREADY from slot to slot must then keep its pace,
  // one cycle behind its due slot at most.
  bit          copy_lower = 1'b0;
  int unsigned filler_lateness = 0;
  int unsigned filler_pace = 0;

  // Arrival cycle of every pixel at the stream, by frame and position. A slot
  // reached inside a run must show its pixel if it was there by then.
  localparam int PRESENT_MARGIN = 4;
  bit     strict_runs = 1'b0;
  int     producer_frames = 0;
  int     display_frames = 0;
  longint arrival             [longint];
  longint last_transfer = 0;

  function automatic longint pixel_key(input int frame, input int row, input int col);
    return (longint'(frame) << 24) + longint'(row * 4096 + col);
  endfunction

  // Production of the next frame held until this many cycles after its line 0
  int              late_start = -1;
  bit              late_held = 1'b0;
  longint unsigned stall_until = 0;

  // Scenario marks
  int              missing_row_from = -1;
  int              missing_row_to = -1;
  int              missing_col = -1;
  int              missing_col_row = -1;

  // Counts per scenario
  int unsigned     background_slots = 0;
  int unsigned     underflow_pulses = 0;
  int unsigned     real_slots = 0;
  int unsigned     frames_checked = 0;

  // Producer frame in production, which the display shows from line 0. Its
  // parity flips at each take, as the frame control's does.
  logic            producer_parity = 1'b0;
  bit              producer_started = 1'b0;

  assign frame_eye_frame_parity = producer_parity;

  always @(posedge clk) begin
    if (rst_n && out_event_underflow) begin
      underflow_pulses++;
    end
  end

  // The background follows an underflow cycle at once, and inside a run
  // every further missing slot has its background ready when it is reached
  bit underflow_seen = 1'b0;
  bit run_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n && display_checked && underflow_seen && axis_tready && !axis_tvalid) begin
      fail($sformatf(
           "no beat in the cycle after an underflow at (%0d, %0d)", display_col, display_line));
    end
    if (rst_n && display_checked && display_frame_live && run_open && axis_tready && !axis_tvalid)
    begin
      fail($sformatf("underflow cycle inside a run at (%0d, %0d)", display_col, display_line));
    end
    underflow_seen <= rst_n && axis_tready && !axis_tvalid;
  end

  // Transfers are checked against the display's own slot position
  always @(posedge clk) begin
    if (axis_tvalid && axis_tready) begin
      logic [PIXEL_W-1:0] data;
      bit                 stale_first;
      transfers++;
      data = axis_tdata[PIXEL_W-1:0];
      if (axis_tdata[TDATA_W-1:PIXEL_W] != '0) begin
        fail("TDATA bits 31:30 set");
      end
      // Slot (0, 0) after a display fault takes whatever was on the port,
      // and counts as an underflow of a frame in production
      stale_first = relock_slot &&
          ((axis_tuser !== 1'b1) || (data != pixel_value(display_frame_parity, 0, 0)));
      if (display_checked && stale_first) begin
        relock_slot = 1'b0;
        relocks++;
        run_open = strict_runs && display_frame_live && (data == BACKGROUND);
        if ((display_line != 0) || (display_col != 0)) begin
          fail($sformatf("relock slot at (%0d, %0d)", display_col, display_line));
        end
        if (display_frame_live) begin
          background_slots++;
        end
      end else if (display_checked) begin
        relock_slot = 1'b0;
        if (axis_tuser !== ((display_line == 0) && (display_col == 0))) begin
          fail($sformatf("TUSER %b at (%0d, %0d)", axis_tuser, display_col, display_line));
        end
        if (axis_tlast !== (display_col == active_width - 1)) begin
          fail($sformatf("TLAST %b at (%0d, %0d)", axis_tlast, display_col, display_line));
        end
        if (strict_runs && run_open) begin
          check_run_slot(data);
        end
        run_open = display_frame_live && (data == BACKGROUND);
        if (data == BACKGROUND) begin
          if (display_frame_live) begin
            background_slots++;
            if (verbose) begin
              $display("tb_slv_stream_out: background at (%0d, %0d)", display_col, display_line);
            end
          end
        end else if (!display_frame_live) begin
          fail($sformatf("pixel %h in a frame that is not produced", data));
        end else if (data != pixel_value(display_frame_parity, display_line, display_col)) begin
          fail($sformatf(
               "slot (%0d, %0d) of frame %0d got %h",
               display_col,
               display_line,
               display_frame_parity,
               data
               ));
        end else begin
          real_slots++;
          if ((display_line >= missing_row_from) && (display_line <= missing_row_to)) begin
            fail($sformatf(
                 "slot (%0d, %0d) of a skipped row shows a pixel", display_col, display_line));
          end
          if ((display_line == missing_col_row) && (display_col == missing_col)) begin
            fail($sformatf("held-back pixel (%0d, %0d) shown", display_col, display_line));
          end
          if ((display_line / 2 == gap_pair) && (display_col >= 2 * gap_quad_from)
              && (display_col < 2 * gap_quad_to)) begin
            fail($sformatf(
                 "slot (%0d, %0d) of a cell never produced shows a pixel", display_col, display_line
                 ));
          end
        end
      end
      if (extra_line_now) begin
        extra_beats++;
        if ((axis_tuser !== 1'b0) || (axis_tlast !== 1'b0) || (data != BACKGROUND)) begin
          fail($sformatf(
               "beat %h TUSER %b TLAST %b in line %0d beyond the height",
               data,
               axis_tuser,
               axis_tlast,
               display_line
               ));
        end
      end
      last_transfer = longint'(cycle);
    end
  end

  // A slot is reached when the one before it is taken
  task automatic check_run_slot(input logic [PIXEL_W-1:0] data);
    longint key;
    bit     present;
    bit     absent;
    key     = pixel_key(display_frames, display_line, display_col);
    present = arrival.exists(key) && (arrival[key] + PRESENT_MARGIN <= last_transfer + 1);
    absent  = !arrival.exists(key) || (arrival[key] >= last_transfer + 1 + PRESENT_MARGIN);
    if (present && (data == BACKGROUND)) begin
      fail($sformatf(
           "slot (%0d, %0d) in a run: pixel there %0d cycles before the slot was reached, got the background",
           display_col,
           display_line,
           last_transfer + 1 - arrival[key]
           ));
    end
    if (absent && (data != BACKGROUND)) begin
      fail($sformatf(
           "slot (%0d, %0d) in a run: pixel not there when reached, got %h",
           display_col,
           display_line,
           data
           ));
    end
  endtask

  task automatic display_line_run(input int line);
    int          start;
    int          due;
    int          raised;
    int unsigned taken;
    @(negedge clk);
    disp_line_start <= 1'b1;
    disp_line_index <= COORD_W'(line);
    display_line = line;
    if (line == 0) begin
      display_width       = (display_mode_width >= 0) ? display_mode_width : active_width;
      display_height      = (display_mode_height >= 0) ? display_mode_height : active_height;
      frame_eye_size_hold = 1'b0;
      if (late_held) begin
        stall_until = cycle + longint'(late_start);
        late_start  = -1;
        late_held   = 1'b0;
      end
      run_open             = 1'b0;
      display_frame_live   = frame_eye_running;
      display_frame_parity = producer_parity;
      display_frames       = producer_frames;
      display_checked      = rst_n;
      display_lossy        = 1'b0;
      relock_slot          = relock_expected;
      relock_expected      = 1'b0;
    end
    start = int'(cycle);
    fork
      begin
        @(negedge clk);
        disp_line_start <= 1'b0;
      end
    join_none
    if (verbose) begin
      $display("tb_slv_stream_out: line %0d at cycle %0d", line, start);
    end
    extra_line_now = ((line >= display_height) && (line < display_height + extra_lines))
        || (copy_lower && (line >= active_height) && (line < display_height));
    if (extra_line_now) begin
      display_checked = 1'b0;
    end
    if (line < display_height + extra_lines) begin
      for (int col = 0; col < display_width; col++) begin
        due = start + SLOT_DELAY + (col * SLOT_PACE) / 100;
        while (int'(cycle) < due) begin
          @(negedge clk);
        end
        if ((line_restart_at >= 0) && (col == line_restart_at)) begin
          line_restart_at = -1;
          relock_expected = 1'b1;
          axis_tready     = 1'b0;
          return;
        end
        display_col = col;
        if ((line == pass_line) && (col >= pass_col) && (col < pass_col + pass_count)) begin
          display_checked = 1'b0;
          relock_expected = 1'b1;
          slots_lost++;
          continue;
        end
        taken       = transfers;
        raised      = int'(cycle);
        axis_tready = 1'b1;
        @(negedge clk);
        if (display_lossy) begin
          axis_tready = 1'b0;
          if (transfers == taken) begin
            relock_expected = 1'b1;
            slots_lost++;
          end
          continue;
        end
        while (transfers == taken) begin
          @(negedge clk);
        end
        slot_lateness = int'(cycle) - 1 - due;
        if (display_checked && (slot_lateness > largest_lateness)) begin
          largest_lateness = slot_lateness;
        end
        if (extra_line_now && (int'(cycle) - 1 - raised > int'(filler_lateness))) begin
          filler_lateness = int'(cycle) - 1 - raised;
        end
        if (extra_line_now && (slot_lateness > filler_pace)) begin
          filler_pace = slot_lateness;
        end
        axis_tready = 1'b0;
      end
    end
    while (int'(cycle) < start + LINE_CYCLES - 1) begin
      @(negedge clk);
    end
    if (display_checked && (int'(cycle) > start + LINE_CYCLES)) begin
      overruns++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Producer model: row pairs left to right, quads in raster order
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned cycle;
    slv_pixel_tag_t  tag;
  } flight_t;

  flight_t     flight                  [$];
  bit          producing = 1'b0;
  int          produce_pair = 0;
  int          produce_quad = 0;
  int          produce_pixel = 0;
  int          skip_pair = -1;
  int          gap_pair = -1;
  int          gap_quad_from = -1;
  int          gap_quad_to = -1;
  int          hold_row = -1;
  int          hold_col = -1;
  bit          hold_released = 1'b0;
  int unsigned late_released = 0;
  int          catch_row = -1;
  int          catch_col = -1;
  bit          catch_released = 1'b0;
  int          stall_row = -1;
  int          stall_col = -1;
  int          stall_next_row = -1;
  int unsigned stall_cycles = 0;
  int          produce_width = WIDTH;
  int          produce_height = HEIGHT;


  function automatic slv_pixel_tag_t producer_tag();
    slv_pixel_tag_t tag;
    tag            = '0;
    tag.frame      = producer_parity;
    tag.row        = COORD_W'(2 * produce_pair + produce_pixel / 2);
    tag.col        = COORD_W'(2 * produce_quad + produce_pixel % 2);
    tag.quad_pos   = slv_quad_pos_e'(produce_pixel);
    tag.first_pass = 1'b1;
    tag.last_pass  = 1'b1;
    return tag;
  endfunction

  function automatic void producer_advance();
    produce_pixel++;
    if (produce_pixel == 4) begin
      produce_pixel = 0;
      produce_quad++;
      if ((produce_pair == gap_pair) && (produce_quad == gap_quad_from)) begin
        produce_quad = gap_quad_to;
      end
      if (produce_quad == produce_width / 2) begin
        produce_quad = 0;
        produce_pair++;
        if (produce_pair == skip_pair) begin
          produce_pair++;
        end
        if (produce_pair == produce_height / 2) begin
          producing = 1'b0;
        end
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_out_head_valid <= 1'b0;
      blend_out_valid      <= 1'b0;
      flight.delete();
    end else begin
      bit held;

      // Released pixels reach the buffer a fixed time later
      blend_out_valid <= 1'b0;
      if ((flight.size() != 0) && (cycle >= flight[0].cycle + PIPE_LATENCY)) begin
        flight_t item;
        item = flight.pop_front();
        blend_out_valid <= 1'b1;
        blend_out_tag   <= item.tag;
        arrival[pixel_key(
          (item.tag.frame==producer_parity)?producer_frames : producer_frames-1,
          int'(item.tag.row),
          int'(item.tag.col)
        )] = longint'(cycle) + 1;
        blend_out_pixel <= pixel_value(item.tag.frame, int'(item.tag.row), int'(item.tag.col));
      end

      if (fetch_out_head_valid && out_fetch_ready) begin
        flight.push_back('{cycle: cycle, tag: fetch_out_head_tag});
        if ((int'(fetch_out_head_tag.row) == hold_row)
            && (int'(fetch_out_head_tag.col) == hold_col)) begin
          late_released++;
        end
        producer_advance();
      end

      held = ((int'(producer_tag().row) == hold_row) && (int'(producer_tag().col) == hold_col)
              && !hold_released)
          || ((int'(producer_tag().row) == catch_row) && (int'(producer_tag().col) == catch_col)
              && !catch_released);
      if (producing && (int'(producer_tag().row) == stall_row)
          && (int'(producer_tag().col) == stall_col)) begin
        stall_until    = cycle + stall_cycles;
        stall_row      = stall_next_row;
        stall_next_row = -1;
      end
      fetch_out_head_valid <= producing && !held && (cycle >= stall_until);
      fetch_out_head_tag   <= producer_tag();
    end
  end

  // The caught-up pixel goes once the stream has reached its slot
  always @(posedge clk) begin
    if ((catch_row >= 0) && (int'(out_raygen_slot.row) == catch_row)
        && (int'(out_raygen_slot.col) == catch_col)) begin
      catch_released <= 1'b1;
    end
  end

  // The held pixel goes once its slot has been filled
  always @(posedge clk) begin
    if ((hold_row >= 0) && !hold_released && axis_tvalid && axis_tready
        && (display_line == hold_row) && (display_col == hold_col)) begin
      hold_released <= 1'b1;
    end
  end

  task automatic start_frame();
    producer_frames++;
    producer_parity = !producer_parity;
    produce_width   = active_width;
    produce_height  = active_height;
    produce_pair    = (skip_pair == 0) ? 1 : 0;
    produce_quad    = 0;
    produce_pixel   = 0;
    producing       = 1'b1;
    if (late_start >= 0) begin
      stall_until = '1;
      late_held   = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  // The producer starts a frame shortly after line H, as at a take point
  task automatic run_frame(input bit produce_next, input int restart_line = -1,
                           input int restart_col = -1, input int reset_line = -1);
    for (int line = 0; line < V_TOTAL; line++) begin
      if ((line == display_height) && produce_next) begin
        // A take at the take point holds the old height until line 0, as
        // frame control does, and then replaces the active copy
        if (next_height >= 0) begin
          frame_eye_size_hold = !no_size_hold;
        end
        fork
          begin
            repeat (TAKE_DELAY) @(negedge clk);
            if (next_height >= 0) begin
              active_height = next_height;
              next_height   = -1;
            end
            start_frame();
          end
        join_none
      end
      if (line == reset_line) begin
        fork
          begin
            repeat (LINE_CYCLES / 5) @(negedge clk);
            rst_n = 1'b0;
            display_checked = 1'b0;
            display_lossy = lossy_after_reset;
            producing = 1'b0;
            producer_parity = 1'b0;
            repeat (3) @(negedge clk);
            rst_n = 1'b1;
          end
        join_none
      end
      if (line == restart_line) begin
        line_restart_at = restart_col;
        display_line_run(line);
        break;
      end
      display_line_run(line);
    end
    if (display_checked) begin
      frames_checked++;
    end
  endtask

  task automatic check_counts(input string scenario, input int unsigned least_background,
                              input int unsigned most_background);
    repeat (4) @(negedge clk);
    $display("tb_slv_stream_out: %s: %0d pixels, %0d background slots, %0d underflow pulses",
             scenario, real_slots, background_slots, underflow_pulses);
    if (underflow_pulses != background_slots) begin
      fail($sformatf(
           "%s: %0d underflow pulses for %0d background slots",
           scenario,
           underflow_pulses,
           background_slots
           ));
    end
    if ((background_slots < least_background) || (background_slots > most_background)) begin
      fail($sformatf(
           "%s: %0d background slots, expected %0d to %0d",
           scenario,
           background_slots,
           least_background,
           most_background
           ));
    end
    background_slots = 0;
    underflow_pulses = 0;
    real_slots       = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Restarts with missing pixels
  // ---------------------------------------------------------------------------
  // Slots passed over in mid-frame leave the stream behind, so the next line 0
  // restarts it. Holding the next frame's production until late_cycles after
  // that line 0 leaves its first rows without a pixel in time. Slot (0, 0)
  // takes the restart's beat and begins a run, so every later slot of those
  // rows gets the background at once, with no underflow cycle.
  task automatic restart_with_late_rows(input string scenario, input int rows,
                                        input int late_cycles, input bit nothing_offered,
                                        input bit restart = 1'b1);
    int unsigned relocks_before;
    relocks_before = relocks;
    pass_line = restart ? HEIGHT / 2 : -1;
    pass_col = WIDTH / 2;
    pass_count = 2;
    late_start = (rows > 0) ? late_cycles : -1;
    if (nothing_offered) begin
      stall_row    = HEIGHT - 1;
      stall_col    = WIDTH - 2;
      stall_cycles = 4 * V_TOTAL * LINE_CYCLES;
    end
    run_frame(1'b1);
    check_counts({scenario, ", frame before it"}, 0, 0);
    pass_line = -1;
    missing_row_from = 0;
    missing_row_to = rows - 1;
    run_frame(1'b1);
    check_counts(scenario, (rows == 0) ? 1 : rows * WIDTH + int'(rows > 1),
                 (rows == 0) ? 1 : rows * WIDTH + int'(rows > 1));
    missing_row_from = -1;
    missing_row_to   = -1;
    if (relocks != relocks_before + int'(restart)) begin
      fail($sformatf(
           "%s: %0d restarts, expected %0d", scenario, relocks - relocks_before, int'(restart)));
    end
    run_frame(1'b1);
    check_counts({scenario, ", next frame"}, 0, 0);
  endtask

  task automatic run_restart_scenarios(input int late_rows);
    if (late_rows == 1) begin
      // Held until just after line 0, so that only row 0 is missing
      restart_with_late_rows("restart with row 0 late", 1, 2, 1'b0);
      restart_with_late_rows("restart with nothing offered and row 0 late", 1, 2, 1'b1);
    end else begin
      // Pixels in time, so that only slot (0, 0) is filled
      restart_with_late_rows("restart with pixels in time", 0, 0, 1'b0);

      // Held until row 1's last slot has passed. Slot (0, 2) is reached then,
      // before its pixel, so it also gets the background.
      restart_with_late_rows("rows 0 and 1 late without a restart", 2,
                             int'(LINE_CYCLES + SLOT_DELAY + (WIDTH * SLOT_PACE) / 100 + 2), 1'b0,
                             1'b0);
      restart_with_late_rows("restart with rows 0 and 1 late", 2,
                             int'(LINE_CYCLES + SLOT_DELAY + (WIDTH * SLOT_PACE) / 100 + 2), 1'b0);
      restart_with_late_rows("restart with nothing offered and rows 0 and 1 late", 2,
                             int'(LINE_CYCLES + SLOT_DELAY + (WIDTH * SLOT_PACE) / 100 + 2), 1'b1);
    end

    // The same restart while no frame is in production fills nothing
    run_frame(1'b0);
    check_counts("frame before the stop", 0, 0);
    frame_eye_running = 1'b0;
    pass_line = HEIGHT / 2;
    pass_col = WIDTH / 2;
    pass_count = 2;
    run_frame(1'b0);
    pass_line = -1;
    run_frame(1'b1);
    check_counts("restart while stopped", 0, 0);
    frame_eye_running = 1'b1;
    run_frame(1'b1);
    check_counts("first produced frame after it", 0, 0);
  endtask

  // Display size changed at the take point of a running engine: lower, then
  // taller. The blanking lines of the lower frame that lie below the new
  // height still belong to it and must leave the finished stream armed.
  task automatic run_size_scenarios();
    next_height = HEIGHT - 8;
    run_frame(1'b1);
    check_counts("frame before the lower one", 0, 0);
    next_height = HEIGHT;
    run_frame(1'b1);
    check_counts("lower frame", 0, 0);
    if (display_height != HEIGHT - 8) begin
      fail($sformatf("display showed %0d lines, expected %0d", display_height, HEIGHT - 8));
    end
    run_frame(1'b1);
    check_counts("taller frame after the lower one", 0, 0);
    if (display_height != HEIGHT) begin
      fail($sformatf("display showed %0d lines, expected %0d", display_height, HEIGHT));
    end
    run_frame(1'b1);
    check_counts("frame after the taller one", 0, 0);
  endtask

  // Display mode changed while the engine is stopped. The display shows its
  // new size from the stopped frame's line 0, while the active copy keeps the
  // old size until an immediate take two lines into the display's blanking.
  // Lines of the copy that are blanking for the display raise no TREADY, so
  // the produced frame after the take must find no beat left on the port.
  task automatic run_mode_change(input int mode_width, input int mode_height);
    int take_line;
    int unsigned lateness_before;
    take_line = mode_height + 2;

    // A stopped frame in the copy's own geometry must keep the display's pace
    run_frame(1'b0);
    check_counts("frame before the stopped one", 0, 0);
    lateness_before   = largest_lateness;
    largest_lateness  = 0;
    frame_eye_running = 1'b0;
    run_frame(1'b1);
    check_counts("stopped frame at the copy's size", 0, 0);
    if (largest_lateness > STOPPED_LATENESS) begin
      fail($sformatf(
           "stopped frame: a slot served %0d cycles late, at most %0d allowed",
           largest_lateness,
           STOPPED_LATENESS
           ));
    end
    if (lateness_before > largest_lateness) begin
      largest_lateness = lateness_before;
    end
    frame_eye_running = 1'b1;
    run_frame(1'b0);
    check_counts("frame after the stopped one, the last before the stop", 0, 0);

    // The display's pace holds through the mode change as well
    lateness_before     = largest_lateness;
    largest_lateness    = 0;
    frame_eye_running   = 1'b0;
    display_mode_width  = mode_width;
    display_mode_height = mode_height;
    for (int line = 0; line < V_TOTAL; line++) begin
      if (line == take_line) begin
        fork
          begin
            repeat (TAKE_DELAY) @(negedge clk);
            active_width  = mode_width;
            active_height = mode_height;
            start_frame();

            // Production waits for slice 0's boundary, two lines later
            stall_until = cycle + 2 * LINE_CYCLES;
          end
        join_none
      end
      display_line_run(line);
    end
    display_mode_width  = -1;
    display_mode_height = -1;
    check_counts($sformatf("stopped frame, display at %0d x %0d", mode_width, mode_height), 0, 0);
    if (largest_lateness > STOPPED_LATENESS) begin
      fail($sformatf(
           "mode change: a slot served %0d cycles late, at most %0d allowed",
           largest_lateness,
           STOPPED_LATENESS
           ));
    end
    if (lateness_before > largest_lateness) begin
      largest_lateness = lateness_before;
    end
    if ((display_width != mode_width) || (display_height != mode_height)) begin
      fail($sformatf(
           "display showed %0d x %0d, expected %0d x %0d",
           display_width,
           display_height,
           mode_width,
           mode_height
           ));
    end

    frame_eye_running = 1'b1;
    run_frame(1'b1);
    check_counts("first produced frame after the mode change", 0, 0);
    if (relocks != 0) begin
      fail($sformatf("%0d restarts at line 0 after the mode change", relocks));
    end
    run_frame(1'b1);
    check_counts("second produced frame after the mode change", 0, 0);
  endtask

  // Immediate take of a lower display size two lines into a stopped frame,
  // while the display keeps its taller mode until its next line 0. The first
  // produced frame's pixels reach the stream in a line that the display
  // still shows, and must wait there for slot (0, 0) of that line 0.
  task automatic run_mode_taller(input int take_height);
    int take_line;
    int boundary_line;
    take_line     = 2;
    boundary_line = take_height + 4;

    run_frame(1'b0);
    check_counts("frame before the stop", 0, 0);
    frame_eye_running = 1'b0;
    run_frame(1'b0);
    check_counts("stopped frame before the take", 0, 0);

    // Production waits for slice 0's boundary in a line beyond the new height
    extra_beats     = 0;
    filler_lateness = 0;
    filler_pace     = 0;
    copy_lower      = 1'b1;
    for (int line = 0; line < V_TOTAL; line++) begin
      if (line == take_line) begin
        fork
          begin
            repeat (TAKE_DELAY) @(negedge clk);
            active_height = take_height;
            start_frame();
            stall_until = cycle + longint'((boundary_line - take_line) * LINE_CYCLES);
          end
        join_none
      end
      if (line == boundary_line) begin
        frame_eye_running = 1'b1;
      end
      display_line_run(line);
    end
    copy_lower = 1'b0;
    extra_line_now = 1'b0;
    $display(
        "tb_slv_stream_out: lines beyond the copy: %0d beats, at most %0d cycles after TREADY, %0d after the due cycle",
        extra_beats, filler_lateness, filler_pace);
    check_counts($sformatf("stopped frame, copy at %0d lines after the take", take_height), 0, 0);
    if (display_height != HEIGHT) begin
      fail($sformatf("display showed %0d lines, expected %0d", display_height, HEIGHT));
    end
    if (extra_beats != (HEIGHT - take_height) * WIDTH) begin
      fail($sformatf(
           "%0d beats in the lines beyond the copy's height, expected %0d",
           extra_beats,
           (HEIGHT - take_height) * WIDTH
           ));
    end
    if (filler_lateness > 1) begin
      fail($sformatf(
           "a slot beyond the copy's height served %0d cycles after its TREADY", filler_lateness));
    end
    if (filler_pace > 1) begin
      fail($sformatf(
           "a slot beyond the copy's height served %0d cycles after its due cycle", filler_pace));
    end

    run_frame(1'b1);
    check_counts("first produced frame after the taller mode", 0, 0);
    if (display_height != take_height) begin
      fail($sformatf("display showed %0d lines, expected %0d", display_height, take_height));
    end
    if (relocks != 0) begin
      fail($sformatf("%0d restarts at line 0 after the taller mode", relocks));
    end
    run_frame(1'b1);
    check_counts("second produced frame after the taller mode", 0, 0);
  endtask

  task automatic finish_test();
    if (overruns != 0) begin
      fail($sformatf("%0d lines overran", overruns));
    end
    $display("tb_slv_stream_out: %0d frames checked, largest slot lateness %0d cycles",
             frames_checked, largest_lateness);
    if (errors == 0) begin
      $display("PASS tb_slv_stream_out");
    end else begin
      $display("FAIL tb_slv_stream_out: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  endtask

  initial begin
    int late_rows;
    int mode_width;
    int mode_height;
    int take_height;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Frame before the first produced one, then clean frames
    frame_eye_running = 1'b0;
    run_frame(1'b1);
    frame_eye_running = 1'b1;
    run_frame(1'b1);
    run_frame(1'b1);
    check_counts("clean frames", 0, 0);
    if (projected_cycles != 0) begin
      fail($sformatf("skip slot ahead of the stream in %0d cycles of clean frames", projected_cycles
           ));
    end
    if ($test$plusargs("size_change")) begin
      run_size_scenarios();
      finish_test();
    end
    if ($value$plusargs(
            "mode_width=%d", mode_width
        ) && $value$plusargs(
            "mode_height=%d", mode_height
        )) begin
      run_mode_change(mode_width, mode_height);
      finish_test();
    end
    if ($value$plusargs("take_height=%d", take_height)) begin
      run_mode_taller(take_height);
      finish_test();
    end
    if ($value$plusargs("restart=%d", late_rows)) begin
      strict_runs = 1'b1;
      run_restart_scenarios(late_rows);
      finish_test();
    end

    // One pixel held until its slot has passed
    // The last pixel of a pair's top row, so that the next slot's pixel is there
    hold_row = HEIGHT / 2;
    hold_col = WIDTH - 1;
    missing_col_row = hold_row;
    missing_col = hold_col;

    // and a pixel that comes after the stream reached its slot, but before
    // the display asks for it, which ends no run and is shown
    catch_row = HEIGHT / 2 + 4;
    catch_col = 0;
    run_frame(1'b1);
    check_counts("single missing pixel", 1, SINGLE_MOST);
    if (late_released != 1) begin
      fail($sformatf("held-back pixel released %0d times", late_released));
    end
    hold_row = -1;
    hold_col = -1;
    hold_released = 1'b0;
    catch_row = -1;
    catch_col = -1;
    catch_released = 1'b0;
    missing_col_row = -1;
    missing_col = -1;

    // A whole row pair never produced
    skip_pair = 5;
    missing_row_from = 10;
    missing_row_to = 11;
    run_frame(1'b1);
    check_counts("missing row pair", 2 * WIDTH, 2 * WIDTH);
    skip_pair = -1;
    missing_row_from = -1;
    missing_row_to = -1;
    run_frame(1'b1);
    check_counts("frame after the missing rows", 0, 0);

    // Columns in mid-row of one row pair never produced, while the producer
    // runs ahead of the stream. Their buffer locations still hold the pixels
    // of the rows three above, which must not be sent. The pixels before the
    // gap may be given up as well, but never replaced by another row's.
    gap_pair = 5;
    gap_quad_from = WIDTH / 8;
    gap_quad_to = 3 * WIDTH / 8;
    run_frame(1'b1);
    check_counts("columns missing in mid-row", 2 * (WIDTH / 2), 2 * (3 * WIDTH / 4));
    gap_pair = -1;
    gap_quad_from = -1;
    gap_quad_to = -1;
    run_frame(1'b1);
    check_counts("frame after the missing columns", 0, 0);

    // Two memory stalls of two lines in mid-line, in consecutive row pairs.
    // The flight of the first row pair began in time and is not projected.
    // The second row pair leaves while the stream is still behind, so its
    // flight moves the skip slot ahead.
    stall_row = HEIGHT / 2;
    stall_next_row = HEIGHT / 2 + 2;
    stall_col = WIDTH / 2;
    stall_cycles = 2 * LINE_CYCLES;
    projected_cycles = 0;
    run_frame(1'b1);
    check_counts("two stalls in mid-line", 1, 8 * WIDTH);
    $display("tb_slv_stream_out: skip slot ahead in %0d cycles", projected_cycles);
    if (projected_cycles == 0) begin
      fail("skip slot never ahead of the stream behind a stall");
    end
    run_frame(1'b0);
    check_counts("frame after the stall", 0, 0);

    // Frame not in production, after a frame that started no other
    frame_eye_running = 1'b0;
    run_frame(1'b1);
    check_counts("frame not in production", 0, 0);
    frame_eye_running = 1'b1;
    run_frame(1'b1);
    check_counts("frame after a stopped one", 0, 0);

    // Line 0 in mid-line restarts the stream. Without a take the frame in
    // flight keeps its parity, so its later rows may still fill their slots.
    run_frame(1'b0, HEIGHT / 2, WIDTH / 3);
    check_counts("frame cut by line 0", 0, 0);
    run_frame(1'b1);
    check_counts("frame after the restart", WIDTH * HEIGHT / 2, WIDTH * HEIGHT);
    if (relocks != 1) begin
      fail($sformatf("%0d relocks after the cut frame", relocks));
    end
    run_frame(1'b1);
    check_counts("second frame after the restart", 0, 0);

    // Reset in mid-frame, then the next frame from its take point
    run_frame(1'b1, -1, -1, HEIGHT / 2);
    run_frame(1'b1);
    check_counts("frame after a reset", 0, 0);

    // Reset in blanking: a blanking line tells the stream that line 0 is next
    run_frame(1'b0, -1, -1, HEIGHT + 2);
    frame_eye_running = 1'b0;
    run_frame(1'b1);
    check_counts("frame after a reset in blanking", 0, 0);
    frame_eye_running = 1'b1;
    run_frame(1'b1);
    check_counts("frame after that", 0, 0);

    // Beats left over from slots that passed before line 0 must not shift
    // the next frame. The first slot of line 0 comes with its strobe.
    relocks = 0;
    pass_line = HEIGHT / 2;
    pass_col = WIDTH / 2;
    pass_count = 2;
    run_frame(1'b1);
    check_counts("produced frame with two slots passed over", 0, 0);
    pass_line = -1;
    run_frame(1'b1);
    check_counts("frame after the passed-over slots", 1, 2);
    run_frame(1'b0);
    check_counts("second frame after the passed-over slots", 0, 0);

    frame_eye_running = 1'b0;
    pass_line = HEIGHT - 1;
    pass_col = 0;
    pass_count = 2;
    run_frame(1'b1);
    check_counts("stopped frame with two slots passed over", 0, 0);
    pass_line = -1;
    frame_eye_running = 1'b1;
    run_frame(1'b1);
    check_counts("first produced frame after them", 1, 2);
    run_frame(1'b1);
    check_counts("second produced frame after them", 0, 0);
    if (relocks != 2) begin
      fail($sformatf("%0d relocks after slots passed over, expected 2", relocks));
    end

    // A core reset with a display that raises TREADY for one cycle per slot
    // until it sees line 0, then the frame from the take of the reset frame
    lossy_after_reset = 1'b1;
    run_frame(1'b1, -1, -1, HEIGHT / 2);
    lossy_after_reset = 1'b0;
    check_counts("reset with slots passing", 0, 0);
    run_frame(1'b1);
    check_counts("frame after slots passed before line 0", 0, 2);
    run_frame(1'b1);
    check_counts("frame after that one", 0, 0);
    $display("tb_slv_stream_out: %0d slots passed over by the display, %0d relocks", slots_lost,
             relocks);

    // A take whose frame comes after one that is not produced, as when
    // ENABLE rises after slice 0's boundary. The stopped frame shows the new
    // parity, and the pixels of the next frame must not count as its own.
    late_start = (HEIGHT + 2) * LINE_CYCLES;
    run_frame(1'b1);
    check_counts("frame before the early take", 0, 0);
    frame_eye_running = 1'b0;
    run_frame(1'b0);
    check_counts("stopped frame with the parity of the next", 0, 0);
    frame_eye_running = 1'b1;
    run_frame(1'b1);
    check_counts("frame from the early take", 0, 0);

    // Two lines beyond the height with no take, as from a display larger
    // than the active copy before the first take, then a stopped frame and
    // the frame from its take
    extra_lines = 2;
    run_frame(1'b0);
    extra_lines = 0;
    extra_line_now = 1'b0;
    if (extra_beats != 2 * WIDTH) begin
      fail($sformatf(
           "%0d beats in the lines beyond the height, expected %0d", extra_beats, 2 * WIDTH));
    end
    frame_eye_running = 1'b0;
    run_frame(1'b1);
    frame_eye_running = 1'b1;
    run_frame(1'b1);
    check_counts("frame after lines beyond the height", 0, 0);
    finish_test();
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_slv_stream_out: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
