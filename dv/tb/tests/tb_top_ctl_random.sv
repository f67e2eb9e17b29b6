// =============================================================================
// tb_top_ctl_random.sv : random register traffic while frames stream
// =============================================================================

module tb_top_ctl_random #(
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
      .TEST_NAME      ("ctl_random"),
      .WATCHDOG_CYCLES(2_500_000)
  ) u_env ();

  localparam int V_TOTAL = 276;
  localparam int POOL_SIZE = 2 * MAX_LAYERS;
  localparam int SIZE_CHANGES = 2;

  // Lines around the take point where a commit or an ENABLE change would
  // race the take, because the take point moves when production runs late
  localparam int TAKE_GUARD_BEFORE = 2;
  localparam int TAKE_GUARD_AFTER = 16;

  // The IRQ path and the counter path cross separately, so an event is given
  // this long to reach IRQ_STATUS after its counter has moved
  localparam int IRQ_SETTLE_PCLK = 8;

  tb_layer_t        pool                     [POOL_SIZE];
  logic      [31:0] irq_enable_image = 32'h0;
  logic      [31:0] irq_status_seen = 32'h0;
  logic      [31:0] counter_seen             [ COUNTERS];
  logic      [31:0] counter_before_clear     [ COUNTERS];
  logic      [31:0] counter_after_clear      [ COUNTERS];
  int               size_changes = 0;
  int               grid_offset = 0;
  int               actions                  [string];

  function automatic void note(input string name, input string detail = "");
    $display("action %s%s at line %0d of frame %0d", name, detail, sb.display_line,
             sb.display_frame);
    if (actions.exists(name)) actions[name]++;
    else actions[name] = 1;
  endfunction

  task automatic wait_lines(input int lines);
    repeat (lines) do @(negedge u_env.clk); while (u_env.disp_line_start !== 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] implemented(input int word);
    int layer_word;
    if (word >= REG_LAYER_BASE / 4) begin
      layer_word = word % (LAYER_STRIDE / 4);
      case (layer_word)
        0: return 32'hFF0F_037F;
        11: return 32'hFFFF_FF80;
        12: return 32'h0000_00FF;
        13: return 32'h1FFF_1FFF;
        14, 15: return 32'h0;
        default: return 32'hFFFF_FFFF;
      endcase
    end
    case (word * 4)
      REG_DISPLAY_SIZE: return 32'h0FFF_0FFF;
      REG_V_TOTAL: return 32'h0000_0FFF;
      REG_LEAD_LINES: return 32'h0000_00FF;
      REG_LEAD_CYCLES, REG_POSE_WINDOW: return 32'h0000_FFFF;
      REG_BACKGROUND: return 32'h3FFF_FFFF;
      REG_GRID_BASE_LEFT_LO, REG_GRID_BASE_RIGHT_LO: return 32'hFFFF_FF80;
      REG_GRID_BASE_LEFT_HI, REG_GRID_BASE_RIGHT_HI: return 32'h0000_00FF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic int random_shadow_word();
    int choice;
    choice = int'($urandom % 4);
    if (choice == 0) return REG_DISPLAY_SIZE / 4 + int'($urandom % 6);
    if (choice == 1) return REG_GRID_BASE_LEFT_LO / 4 + int'($urandom % 4);
    if (choice == 2)
      return ($urandom % 2 ? REG_EYE_POSITION_LEFT : REG_EYE_POSITION_RIGHT) / 4 + int'($urandom % 3);
    return (REG_LAYER_BASE + LAYER_STRIDE * ($urandom % MAX_LAYERS)) / 4 + int'($urandom % 16);
  endfunction

  task automatic check_word(input int word);
    u_env.u_apb.expect_read(APB_ADDR_W'(4 * word), sb.pending[word] & implemented(word));
  endtask

  // Random data under random strobes, at an address with random low bits,
  // read back and put back, so that the pending copy ends unchanged
  task automatic scratch_write();
    int          word;
    logic [31:0] saved;
    logic [ 3:0] strobe;
    word   = random_shadow_word();
    saved  = sb.pending[word];
    strobe = 4'($urandom);
    u_env.u_apb.write(APB_ADDR_W'(4 * word + ($urandom % 4)), $urandom, strobe);
    check_word(word);
    u_env.u_apb.write(APB_ADDR_W'(4 * word), saved);
    check_word(word);
  endtask

  // Pending writes from the take point on, while the take reads the
  // committed copy, which must not hold them
  localparam int PENDING_WAIT_LIMIT = 4;

  task automatic write_during_take();
    logic [31:0] status;
    bit          busy_seen;
    int          word;
    if (!sb.enable || !sb.running) return;
    u_env.wait_line(sb.timing.height);
    busy_seen = 1'b0;
    u_env.u_apb.longest_wait = 0;
    for (int k = 0; k < 12; k++) begin
      word = random_shadow_word();
      u_env.u_apb.write(APB_ADDR_W'(4 * word), sb.pending[word]);
      u_env.u_apb.read(REG_STATUS, status);
      busy_seen = busy_seen || status[2];
    end
    scratch_write();
    if (u_env.u_apb.longest_wait > PENDING_WAIT_LIMIT)
      sb.error($sformatf(
               "an access around the take waited %0d pclk cycles", u_env.u_apb.longest_wait));
    note(busy_seen ? "pending writes, take busy seen" : "pending writes, take busy not seen");
  endtask

  // Accesses that must fail and change nothing
  task automatic error_accesses();
    int word;
    case ($urandom % 6)
      0: u_env.u_apb.expect_error(REG_ID, 1'b1, $urandom);
      1: u_env.u_apb.expect_error(REG_STATUS, 1'b1, $urandom);
      2: u_env.u_apb.expect_error(REG_COUNTER_BASE + 4 * ($urandom % COUNTERS), 1'b1, $urandom);
      3: u_env.u_apb.expect_error(13'h038 + 4 * ($urandom % 2), $urandom % 2, $urandom);
      4: u_env.u_apb.expect_error(13'h128 + 4 * ($urandom % 950), $urandom % 2, $urandom);
      default: begin
        if (MAX_LAYERS < LAYER_LIMIT) begin
          word = int'($urandom % 16);
          u_env.u_apb.expect_error(
              REG_LAYER_BASE + LAYER_STRIDE * (MAX_LAYERS + $urandom % (LAYER_LIMIT - MAX_LAYERS))
              + 4 * word,
              $urandom % 2, $urandom);
        end
      end
    endcase
    for (int k = 0; k < 4; k++) check_word(random_shadow_word());
    u_env.u_apb.expect_read(REG_ID, BLOCK_ID);
    u_env.u_apb.expect_read(REG_CTRL, {31'h0, sb.enable});
    u_env.u_apb.expect_read(REG_IRQ_ENABLE, irq_enable_image);
    u_env.u_apb.expect_read(REG_COMMIT, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Counters and interrupts
  // ---------------------------------------------------------------------------
  // Counter behind each event bit, or -1
  function automatic int counter_of(input int bit_index);
    case (bit_index)
      IRQ_FRAME: return COUNT_FRAMES;
      IRQ_LATE_POSE: return COUNT_LATE_POSES;
      IRQ_LATE_SLICE: return COUNT_LATE_SLICES;
      IRQ_DROP_LEFT: return COUNT_DROPS_LEFT;
      IRQ_DROP_RIGHT: return COUNT_DROPS_RIGHT;
      IRQ_UNDERFLOW_LEFT: return COUNT_UNDERFLOW_LEFT;
      IRQ_UNDERFLOW_RIGHT: return COUNT_UNDERFLOW_RIGHT;
      IRQ_AXI_ERROR: return COUNT_AXI_ERRORS;
      IRQ_TIMING_ERROR: return COUNT_TIMING_ERRORS;
      IRQ_PROTOCOL_ERROR: return COUNT_PROTOCOL_ERRORS;
      default: return -1;
    endcase
  endfunction

  // Counters never fall without a core reset
  task automatic read_counters(output logic [31:0] values[COUNTERS]);
    for (int k = 0; k < COUNTERS; k++) begin
      u_env.u_apb.read(REG_COUNTER_BASE + 4 * k, values[k]);
      if (values[k] < counter_seen[k])
        sb.error($sformatf("counter %0d fell from %0d to %0d", k, counter_seen[k], values[k]));
      counter_seen[k] = values[k];
    end
  endtask

  // A bit must be set when its counter moved after the bit was last cleared,
  // must stay set until cleared, and may be set only when its counter moved
  // after the reading taken before that clear
  task automatic check_irq();
    logic [31:0] earlier [COUNTERS];
    logic [31:0] later   [COUNTERS];
    logic [31:0] status;
    logic [31:0] clear;
    int          counter;
    read_counters(earlier);
    repeat (IRQ_SETTLE_PCLK) @(posedge u_env.pclk);
    u_env.u_apb.read(REG_IRQ_STATUS, status);
    read_counters(later);
    note("interrupt check");
    if (status[31:IRQ_BITS] != 0) sb.error($sformatf("IRQ_STATUS 0x%08h has unused bits", status));
    if (status[IRQ_TAKE_DISCARDED]) sb.error("TAKE_DISCARDED raised with no APB reset");
    if ((irq_status_seen & ~status) != 0)
      sb.error($sformatf(
               "IRQ_STATUS 0x%03h lost bits 0x%03h that were never cleared",
               status,
               irq_status_seen & ~status
               ));
    for (int b = 0; b < IRQ_BITS; b++) begin
      counter = counter_of(b);
      if (counter < 0) continue;
      if (earlier[counter] != counter_after_clear[counter] && !status[b])
        sb.error($sformatf(
                 "IRQ_STATUS bit %0d clear, but counter %0d moved from %0d to %0d since the clear",
                 b,
                 counter,
                 counter_after_clear[counter],
                 earlier[counter]
                 ));
      if (status[b] && later[counter] == counter_before_clear[counter])
        sb.error($sformatf(
                 "IRQ_STATUS bit %0d set, but counter %0d stayed at %0d since the clear",
                 b,
                 counter,
                 later[counter]
                 ));
    end

    // Level interrupt from the bits just read, which stay set until cleared
    repeat (2) @(posedge u_env.pclk);
    #1;
    if ((status & irq_enable_image) != 0 && u_env.irq !== 1'b1)
      sb.error($sformatf(
               "irq low with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", status, irq_enable_image));

    // Clear some of the bits, and write ones to some clear bits
    clear = (status & $urandom) | (~status & $urandom & 32'h7FF);
    repeat (IRQ_SETTLE_PCLK) @(posedge u_env.pclk);
    u_env.u_apb.write(REG_IRQ_STATUS, clear);
    read_counters(earlier);
    for (int b = 0; b < IRQ_BITS; b++) begin
      counter = counter_of(b);
      if (!clear[b] || counter < 0) continue;
      counter_before_clear[counter] = later[counter];
      counter_after_clear[counter]  = earlier[counter];
    end
    irq_status_seen = status & ~clear;

    // A new enable mask now and then
    if ($urandom % 3 == 0) begin
      irq_enable_image = $urandom & 32'h7FF;
      u_env.u_apb.write(REG_IRQ_ENABLE, irq_enable_image);
    end
  endtask

  // STATUS: the core is out of reset, RUNNING in the middle of a produced
  // frame and clear in the middle of a frame after the engine stopped
  task automatic check_status();
    logic [31:0] status;
    int          line;
    int          frame;
    bit          produced;
    bit          stopped;
    line     = sb.display_line;
    frame    = sb.display_frame;
    produced = sb.mode_of(sb.display_frame) == MODE_PRODUCED;
    stopped  = !sb.running && sb.mode_of(sb.display_frame) == MODE_IDLE;
    u_env.u_apb.read(REG_STATUS, status);
    note("status check");
    if (status[31:3] != 0 || !status[0])
      sb.error($sformatf("STATUS 0x%08h with the core out of reset", status));
    if (line > 16 && sb.display_line < sb.timing.height - 16 && sb.display_frame == frame) begin
      if (produced && !status[1])
        sb.error($sformatf(
                 "STATUS 0x%08h: RUNNING clear at line %0d of a produced frame", status, line));
      if (stopped && status[1])
        sb.error($sformatf(
                 "STATUS 0x%08h: RUNNING set at line %0d with the engine stopped", status, line));
      if (status[2]) sb.error($sformatf("STATUS 0x%08h: TAKE_BUSY set at line %0d", status, line));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Control actions
  // ---------------------------------------------------------------------------
  function automatic bit near_take();
    int line;
    line = sb.display_line;
    return line >= sb.timing.height - TAKE_GUARD_BEFORE
        && line <= sb.timing.height + TAKE_GUARD_AFTER;
  endfunction

  task automatic wait_away_from_take();
    while (near_take()) @(negedge u_env.clk);
  endtask

  task automatic rewrite_layer();
    tb_layer_t layer;
    int        layer_index;
    layer = pool[$urandom%POOL_SIZE];
    layer.enable = ($urandom % 6) != 0;
    case ($urandom % 4)
      0: layer.eye_mask = 2'b01;
      1: layer.eye_mask = 2'b10;
      default: layer.eye_mask = 2'b11;
    endcase
    layer_index = int'($urandom % MAX_LAYERS);
    u_env.write_layer(layer_index, layer);
    note("layer written", $sformatf(" (%0d)", layer_index));
  endtask

  // A change of one byte of a layer's CTRL word
  task automatic layer_ctrl_byte();
    int          n;
    logic [31:0] value;
    n = int'($urandom % MAX_LAYERS);
    value = sb.pending[(REG_LAYER_BASE+LAYER_STRIDE*n)/4];
    value[4:0] = {value[4:3] | 2'(1 + $urandom % 3), value[2:1], 1'($urandom % 4 != 0)};
    u_env.u_apb.write(REG_LAYER_BASE + LAYER_STRIDE * n, value, 4'b0001);
    note("layer CTRL byte", $sformatf(" (%0d, 0x%02h)", n, value[7:0]));
  endtask

  task automatic random_commit();
    wait_away_from_take();
    case ($urandom % 5)
      0: begin
        u_env.u_apb.write(REG_COMMIT, 32'h1, 4'b1110);
        note("commit without lane 0");
      end
      1: begin
        u_env.u_apb.write(REG_COMMIT, 32'hFFFF_FFFE);
        note("commit with bit 0 clear");
      end
      default: begin
        u_env.commit();
        note("commit");
      end
    endcase
  endtask

  task automatic new_background();
    u_env.u_apb.write(REG_BACKGROUND, $urandom, 4'($urandom) | 4'b0001);
    note("background");
  endtask

  // An immediate take reads the committed copy some cycles after ENABLE
  // rises, so no commit follows within the take's work
  localparam int IMMEDIATE_TAKE_LINES = 12;

  task automatic toggle_enable();
    wait_away_from_take();
    u_env.enable(!sb.enable);
    if (sb.enable) wait_lines(IMMEDIATE_TAKE_LINES);
    note(sb.enable ? "enable raised" : "enable cleared");
  endtask

  task automatic pose_gap();
    if ($urandom % 2) begin
      u_env.u_pose.late_windows = 1 + int'($urandom % 2);
      note("late pose");
    end else begin
      u_env.u_pose.active = 1'b0;
      wait_lines(1 + $urandom % 60);
      u_env.u_pose.active = 1'b1;
      note("pose gap");
    end
  endtask

  // A new display size is taken at an immediate take: the engine is stopped,
  // the grids and size are committed, and ENABLE rises in the last lines of
  // blanking, where the display follows from its next line 0
  task automatic change_display_size();
    int new_width;
    int new_height;
    if (sb.enable) begin
      wait_away_from_take();
      while (sb.display_line >= sb.timing.height - TAKE_GUARD_BEFORE) @(negedge u_env.clk);
      u_env.enable(1'b0);
    end
    u_env.wait_line(0);
    u_env.wait_line(4);
    new_width  = 32 * (4 + int'($urandom % 5));
    new_height = 32 * (4 + int'($urandom % 5));
    if (new_width > MAX_WIDTH) new_width = MAX_WIDTH;
    u_env.width  = new_width;
    u_env.height = new_height;
    grid_offset += 32'h4000;
    u_env.set_grids(50.0, 0.15, longint'(grid_offset));
    u_env.u_apb.write(REG_DISPLAY_SIZE, {4'h0, 12'(new_height), 4'h0, 12'(new_width)});
    u_env.commit();
    u_env.wait_line(V_TOTAL - 8);
    u_env.u_display.h_active = new_width;
    u_env.u_display.v_active = new_height;
    u_env.enable(1'b1);
    wait_lines(IMMEDIATE_TAKE_LINES);
    $display("FIGURE display changed to %0d x %0d at frame %0d", new_width, new_height,
             sb.display_frame);
    size_changes++;
    note("display size");
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  int frames = 5;

  initial begin
    int last_frame;
    int choice;
    int first_frame;

    void'($value$plusargs("frames=%d", frames));
    u_env.reset_all();
    u_env.set_display(256, 256, 288, V_TOTAL);
    u_env.set_optics();
    u_env.set_background(30'($urandom));
    for (int k = 0; k < POOL_SIZE; k++) pool[k] = u_env.random_quad(200 + k);
    for (int n = 0; n < MAX_LAYERS; n += 1 + $urandom % 2) u_env.write_layer(n, pool[n]);
    u_env.commit();
    foreach (counter_seen[k]) begin
      counter_seen[k] = 0;
      counter_before_clear[k] = 0;
      counter_after_clear[k] = 0;
    end
    u_env.u_mem.ar_stall_percent = 20;
    u_env.u_mem.r_gap_percent = 10;
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
    u_env.start();
    first_frame = sb.display_frame;

    // Random control until the asked number of frames has streamed
    while (sb.display_frame < first_frame + frames) begin
      choice = int'($urandom % 100);
      if (choice < 18) rewrite_layer();
      else if (choice < 24) layer_ctrl_byte();
      else if (choice < 30) new_background();
      else if (choice < 44) random_commit();
      else if (choice < 52) toggle_enable();
      else if (choice < 60) pose_gap();
      else if (choice < 72) check_irq();
      else if (choice < 80) check_status();
      else if (choice < 88) begin
        scratch_write();
        note("scratch write");
      end else if (choice < 93) begin
        error_accesses();
        note("error access");
      end else if (choice < 97) begin
        write_during_take();
      end else if (size_changes < SIZE_CHANGES && sb.display_frame > first_frame) begin
        change_display_size();
      end
      repeat ($urandom % 24) @(posedge u_env.pclk);
      if ($urandom % 4 == 0) wait_lines(int'($urandom % 40));
    end

    // A last committed table, one whole frame from it, and the engine stopped
    if (!sb.enable) begin
      wait_away_from_take();
      u_env.enable(1'b1);
      wait_lines(IMMEDIATE_TAKE_LINES);
    end
    wait_away_from_take();
    u_env.commit();
    u_env.wait_frames(2);
    u_env.stop();
    check_irq();
    check_irq();
    foreach (actions[name]) $display("FIGURE action %-24s %0d", name, actions[name]);
    sb.report_filled();
    u_env.check_counters(0, 1 << 20);
    sb.check_accuracy(2 * 128 * 128);
    u_env.finish();
  end

endmodule
