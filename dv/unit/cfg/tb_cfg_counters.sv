// =============================================================================
// tb_cfg_counters.sv : counter read crossing with resets of each side
// =============================================================================

`timescale 1ps / 1ps

module tb_cfg_counters;
  import slv_pkg::*;

  parameter int unsigned CLK_HALF_PS = 1175;
  parameter int unsigned PCLK_HALF_PS = 1210;

  localparam int unsigned INCREMENT_W = 4;
  localparam int unsigned READ_LIMIT = 200;
  localparam int unsigned SPLIT_ROUNDS = 40;
  localparam int unsigned PULSE_ROUNDS = 80;
  localparam time CORE_PERIOD_PS = 2 * CLK_HALF_PS;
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
    #(311);
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    forever #(PCLK_HALF_PS) pclk = ~pclk;
  end

  always @(posedge clk) clk_cycles++;

  initial begin
    wait (clk_cycles > WATCHDOG_CYCLES);
    $display("FAIL: tb_cfg_counters watchdog expired");
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Alive levels and crossing resets, as in the configuration crossing
  // ---------------------------------------------------------------------------
  logic pclk_core_alive;
  logic clk_apb_alive;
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

  assign clk_cross_rst_n = rst_n && clk_apb_alive;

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
  // Design under test
  // ---------------------------------------------------------------------------
  logic [ COUNTERS-1:0][INCREMENT_W-1:0] core_count_increment = '0;
  logic                                  regs_cdc_count_req = 1'b0;
  logic [          3:0]                  regs_cdc_count_index = '0;
  logic                                  cdc_regs_count_ack;
  logic [COUNTER_W-1:0]                  cdc_regs_count_value;
  logic                                  cdc_regs_core_ready;

  slv_cfg_counters #(
      .INCREMENT_W(INCREMENT_W)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clk_cross_rst_n     (clk_cross_rst_n),
      .clk_apb_up          (clk_apb_up),
      .pclk                (pclk),
      .presetn             (presetn),
      .core_count_increment(core_count_increment),
      .pclk_core_alive     (pclk_core_alive),
      .regs_cdc_count_req  (regs_cdc_count_req),
      .regs_cdc_count_index(regs_cdc_count_index),
      .cdc_regs_count_ack  (cdc_regs_count_ack),
      .cdc_regs_count_value(cdc_regs_count_value),
      .cdc_regs_core_ready (cdc_regs_core_ready)
  );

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

  // Counter model, cleared by the core reset
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_model;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_model <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        count_model[index] <= count_model[index] + COUNTER_W'(core_count_increment[index]);
      end
    end
  end

  bit events_on = 1'b0;

  always @(negedge clk) begin
    for (int index = 0; index < COUNTERS; index++) begin
      core_count_increment[index] <= (events_on && rst_n && $urandom_range(3) == 0) ?
          INCREMENT_W'($urandom_range(1, 15)) : '0;
    end
  end

  // Index timing at the requester: loaded a cycle before the request rises
  // and held until the synchronized acknowledge has fallen
  logic       fetch_req_q = 1'b0;
  logic       fetch_ack_sync_q = 1'b0;
  logic [3:0] fetch_index_q = '0;

  always @(posedge pclk) begin
    if (presetn) begin
      if (dut.pclk_fetch_req_q && !fetch_req_q) begin
        check(dut.pclk_fetch_index_q === fetch_index_q,
              "counter index loaded in the edge that raised its request");
      end
      if (fetch_req_q || fetch_ack_sync_q) begin
        check(dut.pclk_fetch_index_q === fetch_index_q,
              "counter index changed before the acknowledge fell");
      end
    end
    fetch_req_q      <= dut.pclk_fetch_req_q;
    fetch_ack_sync_q <= dut.pclk_ack_sync;
    fetch_index_q    <= dut.pclk_fetch_index_q;
  end

  // ---------------------------------------------------------------------------
  // Crossing data timing
  // ---------------------------------------------------------------------------
  // The crossing paths are constrained to about one core period, so the value
  // must have settled for a core period when pclk takes it, and the index for
  // a core period when clk loads through it. A change in the time step of the
  // sampling edge counts as a race.
  time value_change_ps = 0;
  time value_sample_ps = -1;
  int unsigned value_races = 0;
  int unsigned index_races = 0;
  int unsigned next_index_loads = 0;

  always @(dut.core_value_q) begin
    if (value_sample_ps == $time) value_races++;
    check(value_sample_ps != $time, $sformatf(
          "counter value changed at %0t, in the pclk edge that took it", $time));
    value_change_ps = $time;
  end

  always @(posedge pclk) begin
    if (dut.answer_core === 1'b1) begin
      value_sample_ps = $time;
      if ($time - value_change_ps < CORE_PERIOD_PS) value_races++;
      check($time - value_change_ps >= CORE_PERIOD_PS, $sformatf(
            "pclk took the counter value at %0t, %0d ps after it changed",
            $time,
            $time - value_change_ps
            ));
    end
  end

  // The index may move at a pclk edge of its load. Any other move, by the
  // APB reset, must not fall within a core period before a core load. A
  // load of the next index near a core load under a request withdrawn by
  // the APB reset is only counted.
  time index_load_ps = -1;
  time index_next_ps = -1;
  time index_reset_ps = -1;
  time core_load_ps = -1;

  always @(posedge pclk) begin
    if (dut.index_load === 1'b1) index_load_ps = $time;
  end

  always @(dut.pclk_fetch_index_q) begin
    if (index_load_ps != $time) begin
      index_reset_ps = $time;
      if (core_load_ps == $time) index_races++;
      check(core_load_ps != $time, $sformatf(
            "counter index moved by a reset at %0t, in the clk edge that loaded through it", $time
            ));
    end else begin
      index_next_ps = $time;
      if ($time - core_load_ps < CORE_PERIOD_PS) next_index_loads++;
    end
  end

  always @(posedge clk) begin
    if (dut.core_answer === 1'b1) begin
      core_load_ps = $time;
      if (index_next_ps >= 0 && $time - index_next_ps < CORE_PERIOD_PS) next_index_loads++;
      if (index_reset_ps >= 0 && $time - index_reset_ps < CORE_PERIOD_PS) index_races++;
      check(index_reset_ps < 0 || $time - index_reset_ps >= CORE_PERIOD_PS, $sformatf(
            "clk loaded through the counter index at %0t, %0d ps after a reset moved it",
            $time,
            $time - index_reset_ps
            ));
    end
  end

  // Every core reset, however short, must show as the core down at a pclk
  // edge within three edges of its end, because only that answers a request
  // left standing across it
  bit          down_due = 1'b0;
  int unsigned down_edges = 0;

  always @(negedge rst_n) begin
    down_due   = 1'b1;
    down_edges = 0;
  end

  always @(posedge pclk) begin
    if (down_due && presetn) begin
      if (dut.core_down === 1'b1) begin
        down_due = 1'b0;
      end else if (rst_n) begin
        down_edges++;
        check(down_edges <= 3, $sformatf("core reset not seen as the core down by %0t", $time));
        if (down_edges > 3) down_due = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register side requester
  // ---------------------------------------------------------------------------
  // Same four-phase use as the register file: a request is raised only with
  // the previous acknowledge low, and dropped at the edge after the answer.
  task automatic read_counter(input int unsigned index, output logic [COUNTER_W-1:0] value,
                              output bit done);
    int unsigned waits = 0;
    done = 1'b0;
    @(negedge pclk);
    while (cdc_regs_count_ack === 1'b1 && waits < READ_LIMIT) begin
      @(negedge pclk);
      waits++;
    end
    regs_cdc_count_req   = 1'b1;
    regs_cdc_count_index = 4'(index);
    #1;
    while (cdc_regs_count_ack !== 1'b1 && waits < READ_LIMIT) begin
      @(negedge pclk);
      #1;
      waits++;
    end
    done  = (cdc_regs_count_ack === 1'b1);
    value = cdc_regs_count_value;
    @(negedge pclk);
    regs_cdc_count_req = 1'b0;
  endtask

  task automatic read_exact(string label);
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      logic [COUNTER_W-1:0] value;
      bit done;
      read_counter(index, value, done);
      check(done, $sformatf("%s: read of counter %0d never completed", label, index));
      check(value === count_model[index], $sformatf(
            "%s: counter %0d read %0d, expected %0d", label, index, value, count_model[index]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reads(int unsigned rounds);
    repeat (rounds) begin
      logic [COUNTER_W-1:0] start_count;
      logic [COUNTER_W-1:0] value;
      bit done;
      int unsigned index = $urandom_range(COUNTERS - 1);
      events_on = 1'b1;
      repeat ($urandom_range(5, 40)) @(negedge clk);
      start_count = count_model[index];
      read_counter(index, value, done);
      check(done, "read under events never completed");
      check(COUNTER_W'(value - start_count) <= COUNTER_W'(count_model[index] - start_count),
            $sformatf(
            "counter %0d read %0d outside %0d to %0d", index, value, start_count, count_model[index]
            ));
    end
    events_on = 1'b0;
    repeat (8) @(negedge clk);
    read_exact("quiet reads");
  endtask

  // A core reset while the request waits for its acknowledge. The flop of
  // the request is made to keep its value at the first pclk edge after the
  // core's alive level falls, as a flop sampling that level in the edge's
  // setup window may do while the state register takes the new value.
  int unsigned split_forced = 0;

  task automatic test_forced_split();
    for (int unsigned round = 0; round < SPLIT_ROUNDS; round++) begin
      logic [COUNTER_W-1:0] value;
      logic [COUNTER_W-1:0] start_count;
      bit done;
      int unsigned index = $urandom_range(COUNTERS - 1);
      events_on = 1'b1;
      repeat ($urandom_range(5, 40)) @(negedge clk);
      events_on = 1'b0;
      repeat (4) @(negedge clk);
      start_count = count_model[index];
      fork
        read_counter(index, value, done);
        begin
          logic held;
          wait (dut.pclk_fetch_req_q === 1'b1);
          repeat (round % 3) @(negedge clk);
          #(1 + $urandom_range(0, 2 * CLK_HALF_PS - 2));
          if ($time % 10 == 0) #1;
          rst_n = 1'b0;
          // Only a request still waiting for its acknowledge is held, because
          // an answered one falls at this edge whatever the core does
          held  = dut.pclk_fetch_req_q && !dut.pclk_ack_sync;
          @(posedge pclk);
          #1;
          if (held) begin
            if (dut.pclk_fetch_req_q !== 1'b1) split_forced++;
            force dut.pclk_fetch_req_q = 1'b1;
            @(negedge pclk);
            release dut.pclk_fetch_req_q;
          end
          repeat ($urandom_range(1, 30)) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      check(done, $sformatf("round %0d: read across a core reset never completed", round));
      check(value === 0 || value === start_count, $sformatf(
            "round %0d: read across a core reset returned %0d, expected 0 or %0d",
            round,
            value,
            start_count
            ));
      repeat (8) @(negedge clk);
      read_exact($sformatf("round %0d after the core reset", round));
    end
  endtask

  // A core reset of about one clk cycle soon after the acknowledge rises,
  // while the register side still waits for it. The read returns the count
  // loaded before the reset or zero, and the core must not load again under
  // the request that still stands.
  int unsigned pulse_counts = 0;
  int unsigned pulse_zeros = 0;

  task automatic test_core_pulse_after_ack();
    for (int unsigned round = 0; round < PULSE_ROUNDS; round++) begin
      logic [COUNTER_W-1:0] value;
      logic [COUNTER_W-1:0] start_count;
      bit done;
      int unsigned index = $urandom_range(COUNTERS - 1);
      events_on = 1'b1;
      repeat ($urandom_range(5, 40)) @(negedge clk);
      events_on = 1'b0;
      repeat (4) @(negedge clk);
      start_count = count_model[index];
      fork
        read_counter(index, value, done);
        begin
          wait (dut.core_regs_ack === 1'b1);
          #(1 + $urandom_range(0, 4 * PCLK_HALF_PS));
          if ($time % 10 == 0) #1;
          rst_n = 1'b0;
          @(posedge clk);
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      check(done, $sformatf("round %0d: read across a short core reset never completed", round));
      check(value === 0 || value === start_count, $sformatf(
            "round %0d: read across a short core reset returned %0d, expected 0 or %0d",
            round,
            value,
            start_count
            ));
      if (value === start_count) pulse_counts++;
      else pulse_zeros++;
      repeat (8) @(negedge clk);
      read_exact($sformatf("round %0d after the short core reset", round));
    end
  endtask

  // Reads while the core is held in reset complete at once with zero
  task automatic test_core_down_reads();
    logic [COUNTER_W-1:0] value;
    bit done;
    #(1 + $urandom_range(0, 2 * CLK_HALF_PS - 2));
    if ($time % 10 == 0) #1;
    rst_n = 1'b0;
    repeat (8) @(negedge pclk);
    check(cdc_regs_core_ready === 1'b0, "core shown ready while in reset");
    // The acknowledge comes from a register, never within the request's cycle
    @(negedge pclk);
    regs_cdc_count_req   = 1'b1;
    regs_cdc_count_index = 4'($urandom_range(COUNTERS - 1));
    #1;
    check(cdc_regs_count_ack === 1'b0, "counter acknowledge followed the request within its cycle");
    @(posedge pclk);
    #1;
    check(cdc_regs_count_ack === 1'b1 && cdc_regs_count_value === 0,
          "read during a core reset not answered with zero at the next pclk edge");
    @(negedge pclk);
    regs_cdc_count_req = 1'b0;
    repeat (4) begin
      read_counter($urandom_range(COUNTERS - 1), value, done);
      check(done && value === 0, "read during a core reset did not complete with zero");
    end
    @(negedge clk);
    rst_n = 1'b1;
    repeat (8) @(negedge pclk);
    check(cdc_regs_core_ready === 1'b1, "core not shown ready after its reset");
    read_exact("after a long core reset");
  endtask

  // An APB reset during a read withdraws it, and the next read is answered
  task automatic test_apb_reset_reads();
    repeat (12) begin
      logic [COUNTER_W-1:0] value;
      bit done;
      fork
        begin
          fork
            read_counter($urandom_range(COUNTERS - 1), value, done);
          join_none
          wait (dut.pclk_fetch_req_q === 1'b1);
          repeat ($urandom_range(0, 6)) @(negedge pclk);
          disable fork;
        end
      join
      @(negedge pclk);
      presetn = 1'b0;
      regs_cdc_count_req = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge pclk);
      presetn = 1'b1;
      read_exact("after an APB reset mid-read");
    end
  endtask

  // An APB reset that falls in the core cycle in which the counter value is
  // loaded. The load gate must keep its value until the next clk edge,
  // because flops of the value sampling a gate that moves in their setup
  // window would load a torn value. The reads after the reset must be exact.
  int unsigned load_resets = 0;

  task automatic test_apb_reset_at_load();
    for (int unsigned round = 0; round < SPLIT_ROUNDS; round++) begin
      logic [COUNTER_W-1:0] value;
      bit done;
      fork
        begin
          fork
            read_counter($urandom_range(COUNTERS - 1), value, done);
          join_none
          wait (dut.core_answer === 1'b1);
          #(1 + $urandom_range(0, 2 * CLK_HALF_PS - 4));
          if ($time % 10 == 0) #1;
          if (dut.core_answer === 1'b1) begin
            presetn = 1'b0;
            regs_cdc_count_req = 1'b0;
            #1;
            load_resets++;
            check(dut.core_answer === 1'b1, $sformatf(
                  "round %0d: counter load gate fell with presetn between clk edges", round));
          end
          disable fork;
        end
      join
      @(negedge pclk);
      presetn = 1'b0;
      regs_cdc_count_req = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge pclk);
      presetn = 1'b1;
      read_exact($sformatf("round %0d after an APB reset at the load", round));
    end
  endtask

  // An APB reset in the first core cycles after a request rises, while the
  // core may still load through the index of the withdrawn read
  int unsigned request_resets = 0;

  task automatic test_apb_reset_after_request();
    for (int unsigned round = 0; round < SPLIT_ROUNDS; round++) begin
      logic [COUNTER_W-1:0] value;
      bit done;
      fork
        begin
          fork
            read_counter($urandom_range(1, COUNTERS - 1), value, done);
          join_none
          wait (dut.pclk_fetch_req_q === 1'b1);
          #(1 + $urandom_range(0, 3 * CORE_PERIOD_PS));
          if ($time % 10 == 0) #1;
          if (dut.core_loaded_q !== 1'b1) request_resets++;
          presetn = 1'b0;
          regs_cdc_count_req = 1'b0;
          disable fork;
        end
      join
      repeat ($urandom_range(1, 3)) @(negedge pclk);
      presetn = 1'b1;
      read_exact($sformatf("round %0d after an APB reset behind the request", round));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_cfg_counters: clk %0d ps, pclk %0d ps", 2 * CLK_HALF_PS, 2 * PCLK_HALF_PS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge pclk);
    presetn = 1'b1;
    repeat (8) @(negedge pclk);
    read_exact("after reset");
    test_reads(60);
    test_forced_split();
    test_core_down_reads();
    test_apb_reset_reads();
    test_apb_reset_at_load();
    test_core_pulse_after_ack();
    test_apb_reset_after_request();
    test_reads(20);
    $display("tb_cfg_counters: APB reset fell in the load cycle %0d times", load_resets);
    check(load_resets > 0, "no APB reset fell in the load cycle");
    $display("tb_cfg_counters: short core resets after the acknowledge read %0d counts, %0d zeros",
             pulse_counts, pulse_zeros);
    $display("tb_cfg_counters: APB reset fell before the core load %0d times", request_resets);
    $display("tb_cfg_counters: value taken within a core period of its change %0d times",
             value_races);
    $display("tb_cfg_counters: index moved by a reset within a core period of a load %0d times",
             index_races);
    $display("tb_cfg_counters: next index loaded within a core period of a load %0d times",
             next_index_loads);
    check(request_resets > 0, "no APB reset fell before the core load");
    $display("tb_cfg_counters: request flop held against its new value in %0d of %0d core resets",
             split_forced, SPLIT_ROUNDS);
    if (errors == 0) begin
      $display("PASS: tb_cfg_counters, %0d checks", checks);
    end else begin
      $display("FAIL: tb_cfg_counters, %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
