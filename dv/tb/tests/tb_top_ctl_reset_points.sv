// =============================================================================
// tb_top_ctl_reset_points.sv : one domain's reset at chosen points of a frame
// =============================================================================

module tb_top_ctl_reset_points #(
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
      .TEST_NAME      ("ctl_reset_points"),
      .WATCHDOG_CYCLES(2_000_000)
  ) u_env ();

  localparam int V_TOTAL = 276;

  // Lines kept clear of the take point for resets that must not meet a take
  localparam int TAKE_GUARD_AFTER = 16;

  typedef enum int {
    POINT_FILL,
    POINT_POSE,
    POINT_ACCESS,
    POINT_BLANKING,
    POINT_HELD_COMMIT
  } tb_point_e;

  tb_layer_t        panels            [3];
  logic      [31:0] background;
  bit               apb_domain = 1'b0;
  bit               in_reset = 1'b0;
  int               take_first;
  int               take_last;
  int               points_hit        [string];

  function automatic void note(input string name);
    if (points_hit.exists(name)) points_hit[name]++;
    else points_hit[name] = 1;
  endfunction

  task automatic configure();
    u_env.set_display(256, 256, 288, V_TOTAL);
    u_env.set_optics();
    u_env.set_background(background);
    u_env.write_layer(0, panels[0]);
    u_env.write_layer(MAX_LAYERS / 2, panels[1]);
    u_env.write_layer(MAX_LAYERS - 1, panels[2]);
    u_env.commit();
  endtask

  // Waits for a line of a produced frame in the given range
  task automatic wait_produced(input int first_line, input int last_line);
    do
      @(negedge u_env.clk);
    while (!(sb.mode_of(
        sb.display_frame
    ) == MODE_PRODUCED && sb.display_line >= first_line && sb.display_line <= last_line &&
        !sb.core_in_reset));
  endtask

  // ---------------------------------------------------------------------------
  // Reset points
  // ---------------------------------------------------------------------------
  // Each returns at the falling edge of the clock of the domain to reset,
  // except the access points, which return just after PENABLE has risen.
  bit access_waiting;

  task automatic reach_point(input tb_point_e point, output bit reached);
    int line;
    reached = 1'b1;
    case (point)
      POINT_FILL: begin
        wait_produced(40, 200);
        do
        @(negedge u_env.clk);
        while (!(u_env.axi_rvalid === 1'b1 && u_env.axi_rready === 1'b1 &&
                 u_env.u_mem.outstanding > 2));
      end
      POINT_POSE: begin
        wait_produced(20, 220);
        do @(negedge u_env.clk); while (!(u_env.pose_valid === 1'b1 && u_env.pose_ready === 1'b1));
      end
      POINT_BLANKING: begin
        line = u_env.height + TAKE_GUARD_AFTER + int'($urandom % (V_TOTAL - u_env.height
                                                                  - TAKE_GUARD_AFTER));
        wait_produced(0, u_env.height - 1);
        u_env.wait_line(line);
        repeat ($urandom % 300) @(negedge u_env.clk);
      end
      default: ;
    endcase
  endtask

  // Outputs of the core while it is in reset, from the second cycle
  task automatic watch_core_reset();
    @(posedge u_env.clk);
    while (in_reset) begin
      @(posedge u_env.clk);
      #1;
      if (!in_reset) break;
      if (u_env.pose_ready !== 1'b0 || u_env.axi_arvalid !== 1'b0 || u_env.axi_rready !== 1'b0
          || u_env.left_tvalid !== 1'b0 || u_env.right_tvalid !== 1'b0)
        sb.error($sformatf(
                 "core reset: pose_ready %b ARVALID %b RREADY %b TVALID %b %b",
                 u_env.pose_ready,
                 u_env.axi_arvalid,
                 u_env.axi_rready,
                 u_env.left_tvalid,
                 u_env.right_tvalid
                 ));
    end
  endtask

  // While presetn is low, PREADY is high and nothing completes
  task automatic watch_apb_reset();
    while (in_reset) begin
      @(posedge u_env.pclk);
      #1;
      if (in_reset && u_env.apb_pready !== 1'b1) sb.error("PREADY low during an APB reset");
    end
  endtask

  // Register file kept and counters read as zero during a core reset
  task automatic apb_during_core_reset();
    logic [31:0] value;
    int          waited;
    bit          aborted;
    u_env.u_apb.write(REG_LAYER_BASE + LAYER_STRIDE + 32, 32'h3F00_0000 | ($urandom & 32'hFFFF));
    u_env.u_apb.expect_read(REG_LAYER_BASE + LAYER_STRIDE + 32,
                            sb.pending[(REG_LAYER_BASE+LAYER_STRIDE+32)/4]);
    u_env.u_apb.expect_read(REG_LAYER_BASE + LAYER_STRIDE * (MAX_LAYERS - 1) + 4,
                            sb.pending[(REG_LAYER_BASE+LAYER_STRIDE*(MAX_LAYERS-1)+4)/4]);
    u_env.u_apb.expect_read(REG_CTRL, 32'h1);
    u_env.u_apb.timed_read(REG_COUNTER_BASE + 4 * COUNT_FRAMES, value, waited, aborted);
    if (value !== 32'h0 || waited > 4)
      sb.error($sformatf(
               "FRAMES read during a core reset gave %0h after %0d wait cycles", value, waited));
    repeat (4) @(posedge u_env.pclk);
    u_env.u_apb.expect_read(REG_STATUS, 32'h0, 32'h1);
  endtask

  // Core cycles from the release to each stream's first transfer
  localparam int FIRST_TRANSFER_LIMIT = 4000;

  task automatic time_first_transfers();
    int cycles[EYES];
    cycles = '{-1, -1};
    for (int k = 0; k < FIRST_TRANSFER_LIMIT && (cycles[0] < 0 || cycles[1] < 0); k++) begin
      @(posedge u_env.clk);
      if (cycles[0] < 0 && u_env.left_tvalid === 1'b1 && u_env.left_tready === 1'b1) cycles[0] = k;
      if (cycles[1] < 0 && u_env.right_tvalid === 1'b1 && u_env.right_tready === 1'b1)
        cycles[1] = k;
    end
    $display("FIGURE first transfer %0d cycles after the release left, %0d right", cycles[0],
             cycles[1]);
  endtask

  // Accesses on every port in the first cycle after the release
  task automatic first_accesses();
    logic [31:0] pattern;
    u_env.offer_first_pose();
    fork
      time_first_transfers();
    join_none
    fork
      u_env.check_first_edge(apb_domain ? "APB" : "core");
      begin
        pattern = $urandom & 32'h0000_07FF;
        u_env.u_apb.write(REG_IRQ_ENABLE, pattern);
        u_env.u_apb.expect_read(REG_IRQ_ENABLE, pattern);
        u_env.u_apb.expect_read(REG_ID, BLOCK_ID);
        u_env.u_apb.expect_read(REG_COUNTER_BASE + 4 * COUNT_PROTOCOL_ERRORS, 32'h0);
        if (apb_domain) begin
          u_env.u_apb.expect_read(REG_CTRL, 32'h0);
          u_env.u_apb.expect_read(REG_V_TOTAL, 32'h12C);
          u_env.u_apb.expect_read(REG_LAYER_BASE + 4, 32'h0);
        end
        u_env.u_apb.write(REG_IRQ_ENABLE, 32'h0);
      end
    join
  endtask

  // A release at the first slot asked for, or from a given active line on
  int release_line = -1;

  bit strobe_release = 1'b0;

  task automatic wait_release_line();
    if (release_line >= 0) begin
      while (!(sb.display_line >= release_line && sb.display_line < u_env.height - 4))
      @(negedge u_env.clk);
    end
    if (strobe_release) begin
      do
      @(negedge u_env.clk);
      while (!(u_env.disp_line_start === 1'b1 && u_env.left_tready === 1'b1 &&
               u_env.right_tready === 1'b1));
    end
  endtask

  // Slots that wait longer than the stream's few cycles, with where they were
  localparam int LONG_WAIT = 8;

  initial begin
    int waited[EYES];
    int reported;
    waited   = '{0, 0};
    reported = 0;
    forever begin
      @(posedge u_env.clk);
      #1;
      waited[0] = (u_env.left_tready === 1'b1 && u_env.left_tvalid !== 1'b1) ? waited[0] + 1 : 0;
      waited[1] = (u_env.right_tready === 1'b1 && u_env.right_tvalid !== 1'b1) ? waited[1] + 1 : 0;
      if (u_env.rst_n !== 1'b1) waited = '{0, 0};
      for (int e = 0; e < EYES; e++) begin
        if (waited[e] == LONG_WAIT && reported < 20) begin
          reported++;
          $display("FIGURE eye %0d: slot waiting %0d cycles at line %0d of frame %0d", e,
                   LONG_WAIT, sb.display_line, sb.display_frame);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Core reset at a point
  // ---------------------------------------------------------------------------
  task automatic core_reset_at(input tb_point_e point);
    bit          reached;
    logic [31:0] value;
    bit          slverr;
    bit          aborted;
    bit          waiting;
    int          hold;

    u_env.u_pose.active = 1'b1;
    if (point == POINT_ACCESS) begin
      // A FRAMES read waiting for its value to cross when the reset starts
      wait_produced(40, 200);
      fork
        u_env.u_apb.transfer(REG_COUNTER_BASE + 4 * COUNT_FRAMES, 1'b0, 32'h0, 4'h0, value, slverr,
                             aborted);
        begin
          @(posedge u_env.apb_penable);
          waiting = u_env.apb_pready !== 1'b1;
          rst_core();
        end
      join
      $display("FIGURE FRAMES read cut by the core reset gave %0d, waiting %0d", value, waiting);
      if (waiting && value !== 32'h0)
        sb.error($sformatf("a counter read waiting at a core reset completed with %0d", value));
      if (slverr) sb.error("a counter read cut by a core reset completed with PSLVERR");
      note(waiting ? "core reset, counter read waiting" : "core reset, counter read done");
    end else if (point == POINT_HELD_COMMIT) begin
      // A COMMIT held by the take when the reset starts, which must complete
      wait_produced(20, 200);
      panels[0].pose = pose_facing(1.9, -8.0, 3.0, 12.0, -15.0, 6.0);
      u_env.write_layer(0, panels[0]);
      u_env.wait_after_take_point((take_first + take_last) / 2 - 2);
      waiting = 1'b0;
      fork
        u_env.commit();
        begin
          @(posedge u_env.apb_penable);
          repeat (2) @(negedge u_env.clk);
          waiting = u_env.apb_pready !== 1'b1 && u_env.apb_penable === 1'b1;
          rst_core();
        end
      join
      note(waiting ? "core reset, COMMIT held" : "core reset, COMMIT not held");
    end else begin
      reach_point(point, reached);
      rst_core();
      note($sformatf("core reset, %s", point.name()));
    end

    hold = 20 + int'($urandom % 300);
    fork
      watch_core_reset();
      begin
        apb_during_core_reset();
        repeat (hold) @(negedge u_env.clk);
        wait_release_line();
        u_env.wait_ready_edge();
        u_env.rst_n = 1'b1;
        sb.core_reset(1'b0);
        in_reset = 1'b0;
        $display(
            "FIGURE core reset released at line %0d of frame %0d, cycle %0d, %0d cycles after a line start, display column %0d",
            sb.display_line, sb.display_frame, sb.cycle, sb.cycle - sb.last_line_start,
            u_env.u_display.col);
      end
    join
    first_accesses();
  endtask

  task automatic rst_core();
    u_env.rst_n = 1'b0;
    sb.core_reset(1'b1);
    in_reset = 1'b1;
    $display("FIGURE core reset at line %0d of frame %0d, cycle %0d, %0d cycles after a line start",
             sb.display_line, sb.display_frame, sb.cycle, sb.cycle - sb.last_line_start);
  endtask

  // ---------------------------------------------------------------------------
  // APB reset at a point
  // ---------------------------------------------------------------------------
  task automatic rst_apb();
    u_env.presetn = 1'b0;
    sb.apb_reset();
    in_reset = 1'b1;
    $display("FIGURE APB reset at line %0d of frame %0d", sb.display_line, sb.display_frame);
  endtask

  task automatic apb_reset_at(input tb_point_e point);
    bit          reached;
    logic [31:0] value;
    bit          slverr;
    bit          aborted;
    int          hold;

    u_env.u_pose.active = 1'b1;
    if (point == POINT_ACCESS) begin
      // A FRAMES read cut in its access phase, which must not complete
      wait_produced(40, 200);
      fork
        u_env.u_apb.transfer(REG_COUNTER_BASE + 4 * COUNT_FRAMES, 1'b0, 32'h0, 4'h0, value, slverr,
                             aborted);
        begin
          @(posedge u_env.apb_penable);
          rst_apb();
        end
      join
      if (!aborted) sb.error("an APB read completed after presetn fell in its access phase");
      note("APB reset in an access");
    end else begin
      // A reset at the pose point must keep clear of the take as well
      reach_point(point, reached);
      while (sb.display_line >= u_env.height - 2 && sb.display_line < u_env.height + TAKE_GUARD_AFTER)
      @(negedge u_env.clk);
      rst_apb();
      note($sformatf("APB reset, %s", point.name()));
    end

    hold = 2 + int'($urandom % 20);
    fork
      watch_apb_reset();
      begin
        repeat (hold) @(posedge u_env.pclk);
        wait_release_line();
        do
        @(negedge u_env.pclk);
        while (!(u_env.left_tready === 1'b1 && u_env.right_tready === 1'b1));
        u_env.presetn = 1'b1;
        in_reset = 1'b0;
        $display("FIGURE APB reset released at line %0d of frame %0d", sb.display_line,
                 sb.display_frame);
      end
    join
    first_accesses();

    // The frame in production completes and the engine stops, then the block
    // is programmed again and enabled while stopped
    do u_env.wait_line(0); while (sb.mode_of(sb.display_frame) == MODE_PRODUCED);
    u_env.wait_line(20);
    u_env.u_apb.expect_read(REG_STATUS, 32'h1, 32'h3);
    configure();
    u_env.enable(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    tb_point_e points [$];
    string     domain;
    string     wanted;
    int        start;

    if (!$value$plusargs("domain=%s", domain)) domain = "core";
    apb_domain = domain == "apb";
    void'($value$plusargs("release_line=%d", release_line));
    strobe_release = $test$plusargs("strobe_release");
    background = 32'($urandom) & 32'h3FFF_FFFF;
    u_env.reset_all();
    void'($value$plusargs("error_limit=%d", sb.error_limit));
    panels[0] = u_env.quad(pose_facing(2.0, -6.0, 4.0, 15.0, -10.0, 5.0), 1.5, 1.1, 150, 110, 40);
    panels[1] = u_env.random_quad(41);
    panels[2] = u_env.quad(
        pose_facing(
            2.4, 5.0, -2.0, -20.0, 10.0, -8.0
        ),
        1.2,
        0.9,
        120,
        90,
        42,
        FMT_RGB10A2,
        1'b1,
        1'b0
    );
    configure();
    u_env.u_mem.ar_stall_percent = 20;
    u_env.u_mem.r_gap_percent = 10;
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();
    u_env.wait_frames(1);

    // Points named by +points=, each once, in random order
    if (!$value$plusargs("points=%s", wanted)) wanted = "fill,pose,access,blanking,commit";
    wanted = {wanted, ","};
    start  = 0;
    for (int k = 0; k < wanted.len(); k++) begin
      if (wanted[k] != ",") continue;
      case (wanted.substr(
          start, k - 1
      ))
        "fill": points.push_back(POINT_FILL);
        "pose": points.push_back(POINT_POSE);
        "access": points.push_back(POINT_ACCESS);
        "blanking": points.push_back(POINT_BLANKING);
        "commit": if (!apb_domain) points.push_back(POINT_HELD_COMMIT);
        default: sb.error($sformatf("unknown reset point %s", wanted.substr(start, k - 1)));
      endcase
      start = k + 1;
    end
    if (points.size() == 0) sb.error("no reset point chosen");
    foreach (points[k])
    if (points[k] == POINT_HELD_COMMIT) u_env.measure_take(take_first, take_last);
    points.shuffle();
    foreach (points[k]) begin
      $display("reset point %0d: %s", k, points[k].name());
      if (apb_domain) apb_reset_at(points[k]);
      else core_reset_at(points[k]);
    end

    // One whole frame after the last reset, then stopped
    u_env.wait_frames(2);
    u_env.stop();
    foreach (points_hit[name]) $display("FIGURE point %-36s %0d", name, points_hit[name]);
    u_env.check_counters();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
