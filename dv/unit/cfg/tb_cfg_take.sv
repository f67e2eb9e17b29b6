// =============================================================================
// tb_cfg_take.sv : configuration take with APB resets in its hold window
// =============================================================================

`timescale 1ps / 1ps

module tb_cfg_take;
  import slv_pkg::*;

  parameter int unsigned MAX_LAYERS = 16;
  parameter int unsigned CLK_HALF_PS = 1175;
  parameter int unsigned PCLK_HALF_PS = 1210;

  localparam int unsigned TAKE_LIMIT = 2000;
  localparam int unsigned SPLIT_ROUNDS = 24;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            pclk = 1'b0;
  logic            rst_n = 1'b0;
  logic            presetn = 1'b0;
  longint unsigned clk_cycles = 0;

  initial begin
    #(293);
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    forever #(PCLK_HALF_PS) pclk = ~pclk;
  end

  always @(posedge clk) clk_cycles++;

  initial begin
    wait (clk_cycles > WATCHDOG_CYCLES);
    $display("FAIL: tb_cfg_take watchdog expired");
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // The whole crossing, so that the take and ENABLE read its own synchronizers
  slv_cfg_t                         regs_cdc_committed = '0;
  logic                             regs_enable = 1'b1;
  logic                             cdc_regs_take_busy;
  logic                             cdc_regs_count_ack;
  logic             [COUNTER_W-1:0] cdc_regs_count_value;
  logic                             cdc_regs_core_ready;
  logic                             cdc_regs_running;
  logic             [ IRQ_BITS-1:0] cdc_regs_event;
  logic                             cdc_frame_enable;
  logic                             frame_cdc_take_req = 1'b0;
  logic                             cdc_frame_take_done;
  logic                             cdc_frame_take_valid;
  slv_cfg_t                         cdc_core_active;
  slv_level_table_t                 cdc_core_levels;

  slv_cfg_cdc #(
      .MAX_LAYERS(MAX_LAYERS)
  ) dut (
      .pclk                (pclk),
      .presetn             (presetn),
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_cdc_committed  (regs_cdc_committed),
      .regs_cdc_enable     (regs_enable),
      .cdc_regs_take_busy  (cdc_regs_take_busy),
      .regs_cdc_count_req  (1'b0),
      .regs_cdc_count_index(4'd0),
      .cdc_regs_count_ack  (cdc_regs_count_ack),
      .cdc_regs_count_value(cdc_regs_count_value),
      .cdc_regs_core_ready (cdc_regs_core_ready),
      .cdc_regs_running    (cdc_regs_running),
      .cdc_regs_event      (cdc_regs_event),
      .cdc_frame_enable    (cdc_frame_enable),
      .frame_cdc_take_req  (frame_cdc_take_req),
      .cdc_frame_take_done (cdc_frame_take_done),
      .cdc_frame_take_valid(cdc_frame_take_valid),
      .frame_cdc_running   (1'b0),
      .cdc_core_active     (cdc_core_active),
      .cdc_core_levels     (cdc_core_levels),
      .core_cdc_events     ('0)
  );

  // ---------------------------------------------------------------------------
  // ENABLE as the core sees it across APB resets
  // ---------------------------------------------------------------------------
  // Every APB reset must show ENABLE low for a cycle at least, and once the
  // alive level has fallen ENABLE must stay low until software writes it
  // again
  bit apb_reset_open = 1'b0;
  bit enable_low_seen = 1'b1;
  bit apb_down_seen = 1'b0;
  bit enable_written = 1'b1;

  task automatic apb_reset_begin();
    apb_reset_open             = 1'b1;
    enable_low_seen            = 1'b0;
    apb_down_seen              = 1'b0;
    enable_written             = 1'b0;
    presetn                    = 1'b0;
    regs_enable                = 1'b0;
    regs_cdc_committed         = '0;
    regs_cdc_committed.general = GLOBAL_CFG_RESET;
  endtask

  // Software writes ENABLE again a few pclk cycles after the reset ends
  task automatic apb_reset_end();
    presetn = 1'b1;
    repeat ($urandom_range(1, 6)) @(negedge pclk);
    regs_enable    = 1'b1;
    enable_written = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("%s", message);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && apb_reset_open) begin
      if (!cdc_frame_enable) enable_low_seen = 1'b1;
      if (!dut.clk_apb_up) apb_down_seen = 1'b1;
      check(!(cdc_frame_enable && apb_down_seen && !enable_written),
            "ENABLE written before the APB reset seen high after it");
    end
  end

  // ENABLE and the alive level must never move between clk edges, whatever
  // presetn does
  longint unsigned clk_edge_time = 0;

  always @(posedge clk) clk_edge_time = $time;

  always @(cdc_frame_enable or dut.clk_apb_up) begin
    if (rst_n) begin
      check($time == clk_edge_time, $sformatf(
            "ENABLE or alive level moved at %0t, between clk edges", $time));
    end
  end

  // Closes the watch of one APB reset
  task automatic apb_reset_checked(string label);
    check(enable_low_seen, $sformatf("%s: ENABLE never seen low across the APB reset", label));
    check(apb_down_seen, $sformatf("%s: alive level never seen low across the APB reset", label));
    apb_reset_open = 1'b0;
  endtask

  // Random committed copy, layers past MAX_LAYERS left at zero
  function automatic slv_cfg_t random_cfg();
    slv_cfg_t cfg = '0;
    cfg.general.width        = 12'($urandom_range(1, 60) * 32);
    cfg.general.height       = 12'($urandom_range(1, 60) * 32);
    cfg.general.v_total      = 12'($urandom());
    cfg.general.lead_lines   = 8'($urandom());
    cfg.general.lead_cycles  = 16'($urandom());
    cfg.general.pose_window  = 16'($urandom());
    cfg.general.grid_base[0] = LINE_ADDR_W'({$urandom(), $urandom()});
    cfg.general.grid_base[1] = LINE_ADDR_W'({$urandom(), $urandom()});
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      cfg.layer[layer].enable     = 1'($urandom());
      cfg.layer[layer].levels     = 4'($urandom());
      cfg.layer[layer].size_a     = $urandom();
      cfg.layer[layer].tex_base   = LINE_ADDR_W'({$urandom(), $urandom()});
      cfg.layer[layer].tex_width  = TEX_DIM_W'($urandom_range(1, 4096));
      cfg.layer[layer].tex_height = TEX_DIM_W'($urandom_range(1, 4096));
    end
    return cfg;
  endfunction

  // Line offsets of the mip levels, from the layout formula of the textures
  function automatic slv_level_table_t levels_of(slv_cfg_t cfg);
    slv_level_table_t table_value = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      longint offset = 0;
      int width0 = cfg.layer[layer].tex_width;
      int height0 = cfg.layer[layer].tex_height;
      for (int level = 0; level < LEVEL_LIMIT; level++) begin
        int width_l = (width0 >> level) > 1 ? (width0 >> level) : 1;
        int height_l = (height0 >> level) > 1 ? (height0 >> level) : 1;
        table_value[layer][level] = LEVEL_OFFSET_W'(offset);
        offset += ((width_l + 7) / 8) * ((height_l + 3) / 4);
      end
    end
    return table_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Take from frame control, held until done
  // ---------------------------------------------------------------------------
  task automatic core_take(output bit done, output bit valid);
    int unsigned waits = 0;
    @(negedge clk);
    frame_cdc_take_req = 1'b1;
    do begin
      @(negedge clk);
      waits++;
    end while (cdc_frame_take_done !== 1'b1 && waits < TAKE_LIMIT);
    done = (cdc_frame_take_done === 1'b1);
    valid = cdc_frame_take_valid;
    frame_cdc_take_req = 1'b0;
  endtask

  task automatic take_checked(string label);
    bit done;
    bit valid;
    slv_cfg_t expected;
    regs_cdc_committed = random_cfg();
    expected = regs_cdc_committed;
    core_take(done, valid);
    check(done, $sformatf("%s: take never completed", label));
    check(valid, $sformatf("%s: take not valid", label));
    check(cdc_core_active === expected, $sformatf("%s: active copy differs", label));
    check(cdc_core_levels === levels_of(expected), $sformatf(
          "%s: level table differs from the reference", label));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Take states by name
  // A hierarchical reference to an enum constant of an instance whose
  // parameters are overridden crashes Verilator, and a string compare that
  // it can carry into a wait gives it C++ that does not compile, so the
  // states are named in a process of their own.
  logic take_state_request = 1'b0;
  logic take_state_hold = 1'b0;

  always @(dut.u_take.state_q) begin
    take_state_request = (dut.u_take.state_q.name() == "TAKE_REQUEST");
    take_state_hold    = (dut.u_take.state_q.name() == "TAKE_HOLD");
  end

  // An APB reset in the last cycles of the hold window, reaching the ENABLE
  // synchronizer and the alive level's synchronizer one edge apart, in either
  // order, as two synchronizers sampling one reset may resolve it. Stage 0 of
  // one of them is made to keep its old value at the first clk edge after
  // presetn falls. The take must complete with the captured copy or be
  // discarded with nothing changed, and ENABLE must agree with the take.
  localparam int unsigned SPLIT_FIRST = 2;
  localparam int unsigned SPLIT_POINTS = 5;

  int unsigned split_forced = 0;
  int unsigned split_valid = 0;
  int unsigned split_discarded = 0;

  task automatic test_forced_split();
    for (int unsigned round = 0; round < SPLIT_ROUNDS; round++) begin
      bit done;
      bit valid;
      slv_cfg_t expected;
      slv_cfg_t active_before;
      slv_level_table_t levels_before;
      regs_cdc_committed = random_cfg();
      expected = regs_cdc_committed;
      active_before = cdc_core_active;
      levels_before = cdc_core_levels;
      fork
        core_take(done, valid);
        begin
          logic [1:0] stages_before;
          int unsigned hold_point;
          hold_point = SPLIT_FIRST + (round / 2) % SPLIT_POINTS;
          wait (take_state_hold && dut.u_take.hold_count_q == ($bits(
              dut.u_take.hold_count_q
          ))'(hold_point));
          #(1 + $urandom_range(0, CLK_HALF_PS - 2));
          if ($time % 10 == 0) #1;
          apb_reset_begin();
          stages_before = round[0] ? dut.u_apb_up_sync.stage_q : dut.u_enable_sync.stage_q;
          @(posedge clk);
          #1;
          if (round[0]) begin
            if (dut.u_apb_up_sync.stage_q[0] !== stages_before[0]) split_forced++;
            force dut.u_apb_up_sync.stage_q = {stages_before[0], stages_before[0]};
            @(negedge clk);
            release dut.u_apb_up_sync.stage_q;
          end else begin
            if (dut.u_enable_sync.stage_q[0] !== stages_before[0]) split_forced++;
            force dut.u_enable_sync.stage_q = {stages_before[0], stages_before[0]};
            @(negedge clk);
            release dut.u_enable_sync.stage_q;
          end
          repeat ($urandom_range(1, 4)) @(negedge pclk);
          apb_reset_end();
        end
      join
      check(done, $sformatf("round %0d: take across an APB reset never completed", round));
      if (valid) begin
        split_valid++;
        check(cdc_core_active === expected, $sformatf(
              "round %0d: active copy is not the captured copy", round));
        check(cdc_core_levels === levels_of(expected), $sformatf(
              "round %0d: level table differs from the reference", round));
      end else begin
        split_discarded++;
        check(cdc_core_active === active_before, $sformatf(
              "round %0d: discarded take changed the active copy", round));
        check(cdc_core_levels === levels_before, $sformatf(
              "round %0d: discarded take changed the level table", round));
      end
      wait (cdc_frame_enable === 1'b1);
      repeat (20) @(negedge clk);
      apb_reset_checked($sformatf("round %0d", round));
      take_checked($sformatf("round %0d, take after the APB reset", round));
    end
  endtask

  // An APB reset at each point of a take that frame control has asked for:
  // the request just raised, the request waiting for its acknowledge, the
  // capture cycle and every cycle of the hold window. The reset writes the
  // committed copy, and software writes ENABLE again one to six pclk cycles
  // after it ends. Up to the fourth cycle of acknowledge after the capture
  // the take must be discarded with nothing changed. A later reset may let
  // it complete, but only with the copy captured before the reset. The next
  // take must be valid.
  localparam int unsigned POINTS = 10;
  localparam int unsigned CONFIRM_POINTS = 7;
  localparam int unsigned POINT_ROUNDS = 6;

  int unsigned point_discarded[POINTS];

  task automatic reach_point(int unsigned point);
    if (point == 0) begin
      wait (take_state_request);
    end else if (point == 1) begin
      int unsigned extra = $urandom_range(0, 2);
      wait (take_state_request);
      @(negedge clk);
      repeat (extra) begin
        if (take_state_request && dut.u_take.core_ack_sync !== 1'b1) @(negedge clk);
      end
    end else if (point == 2) begin
      wait (dut.u_take.capture === 1'b1);
    end else begin
      wait (take_state_hold &&
            dut.u_take.hold_count_q == ($bits(dut.u_take.hold_count_q))'(point - 3));
    end
  endtask

  task automatic test_reset_in_path();
    for (int unsigned point = 0; point < POINTS; point++) begin
      point_discarded[point] = 0;
      for (int unsigned round = 0; round < POINT_ROUNDS; round++) begin
        bit done;
        bit valid;
        slv_cfg_t active_before;
        slv_level_table_t levels_before;
        slv_cfg_t expected;
        regs_cdc_committed = random_cfg();
        expected = regs_cdc_committed;
        active_before = cdc_core_active;
        levels_before = cdc_core_levels;
        fork
          core_take(done, valid);
          begin
            reach_point(point);
            #(1 + $urandom_range(0, CLK_HALF_PS - 2));
            if ($time % 10 == 0) #1;
            apb_reset_begin();
            if (round % 2 == 0) begin
              #($urandom_range(1, 2 * PCLK_HALF_PS - 2));
            end else begin
              repeat ($urandom_range(1, 4)) @(negedge pclk);
            end
            apb_reset_end();
          end
        join
        check(done, $sformatf("point %0d, round %0d: take never completed", point, round));
        if (point < CONFIRM_POINTS) begin
          check(!valid, $sformatf(
                "point %0d, round %0d: take completed across an APB reset", point, round));
        end
        if (valid) begin
          check(cdc_core_active === expected, $sformatf(
                "point %0d, round %0d: take completed from another copy than the captured one",
                point,
                round
                ));
          check(cdc_core_levels === levels_of(expected), $sformatf(
                "point %0d, round %0d: level table differs from the reference", point, round));
        end else begin
          point_discarded[point]++;
          check(cdc_core_active === active_before, $sformatf(
                "point %0d, round %0d: discarded take changed the active copy", point, round));
          check(cdc_core_levels === levels_before, $sformatf(
                "point %0d, round %0d: discarded take changed the level table", point, round));
        end
        wait (cdc_frame_enable === 1'b1);
        repeat (20) @(negedge clk);
        apb_reset_checked($sformatf("point %0d, round %0d", point, round));
        take_checked($sformatf("point %0d, round %0d, take after the APB reset", point, round));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_cfg_take: clk %0d ps, pclk %0d ps", 2 * CLK_HALF_PS, 2 * PCLK_HALF_PS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge pclk);
    presetn = 1'b1;
    repeat (8) @(negedge clk);
    repeat (4) take_checked("take");
    test_forced_split();
    test_reset_in_path();
    for (int unsigned point = 0; point < POINTS; point++) begin
      $display("tb_cfg_take: APB reset at point %0d, %0d of %0d takes discarded", point,
               point_discarded[point], POINT_ROUNDS);
    end
    $display("tb_cfg_take: one synchronizer forced an edge behind the other in %0d of %0d rounds",
             split_forced, SPLIT_ROUNDS);
    $display("tb_cfg_take: takes across the reset valid %0d, discarded %0d", split_valid,
             split_discarded);
    if (errors == 0) begin
      $display("PASS: tb_cfg_take MAX_LAYERS=%0d, %0d checks", MAX_LAYERS, checks);
    end else begin
      $display("FAIL: tb_cfg_take MAX_LAYERS=%0d, %0d of %0d checks failed", MAX_LAYERS, errors,
               checks);
    end
    $finish;
  end

endmodule
