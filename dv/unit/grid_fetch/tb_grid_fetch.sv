// =============================================================================
// tb_grid_fetch.sv : grid fetch against a line memory model
// =============================================================================

`timescale 1ns / 1ps

module tb_grid_fetch;
  import slv_pkg::*;

  localparam int unsigned MAX_WIDTH = 1920;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  slv_global_cfg_t                              global_cfg;
  logic                                         frame_start;
  logic            [EYES-1:0]                   slice_done;
  logic                                         req_valid;
  logic                                         req_ready;
  slv_read_req_t                                req;
  logic                                         beat_valid;
  slv_read_beat_t                               beat;
  logic            [EYES-1:0][       SLICE_W:0] rows_loaded;
  logic            [EYES-1:0]                   raygen_read;
  logic            [EYES-1:0][     SLICE_W-1:0] raygen_slice;
  logic            [EYES-1:0][GRID_POINT_W-1:0] raygen_point;
  slv_ray_t        [EYES-1:0][             1:0] raygen_corner;
  logic            [EYES-1:0]                   binner_read;
  logic            [EYES-1:0][     SLICE_W-1:0] binner_slice;
  logic            [EYES-1:0][GRID_POINT_W-1:0] binner_point;
  slv_ray_t        [EYES-1:0][             1:0] binner_corner;

  slv_grid_fetch #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cdc_grid_global       (global_cfg),
      .frame_grid_frame_start(frame_start),
      .eye_grid_slice_done   (slice_done),
      .grid_axi_req_valid    (req_valid),
      .axi_grid_req_ready    (req_ready),
      .grid_axi_req          (req),
      .axi_grid_beat_valid   (beat_valid),
      .axi_grid_beat         (beat),
      .grid_eye_rows_loaded  (rows_loaded),
      .raygen_grid_read      (raygen_read),
      .raygen_grid_slice     (raygen_slice),
      .raygen_grid_point     (raygen_point),
      .grid_raygen_corner    (raygen_corner),
      .binner_grid_read      (binner_read),
      .binner_grid_slice     (binner_slice),
      .binner_grid_point     (binner_point),
      .grid_binner_corner    (binner_corner)
  );

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned lines_read = 0;
  logic [LINE_ADDR_W-1:0] error_line = '1;
  logic [LINE_ADDR_W-1:0] pending_line[$];
  int unsigned pending_due[$];
  int unsigned cycle = 0;
  int unsigned ready_percent = 70;

  function automatic logic [31:0] memory_word(logic [ADDR_W-1:0] byte_address);
    logic [31:0] mix;
    mix = byte_address[31:0] ^ {byte_address[39:32], 24'h5A5A5A};
    mix = mix * 32'h9E37_79B1;
    return mix ^ (mix >> 15);
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    req_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (req_valid && req_ready) begin
      pending_line.push_back(req.line);
      if (in_frame(req.line)) lines_read++;
      pending_due.push_back(cycle + $urandom_range(40, 4));
    end
  end

  // Lines return in request order, four beats each, no gaps inside a line
  initial begin
    beat_valid = 1'b0;
    beat = '0;
    forever begin
      @(posedge clk);
      #0.1;
      beat_valid = 1'b0;
      if (pending_line.size() != 0 && pending_due[0] <= cycle) begin
        logic [LINE_ADDR_W-1:0] line;
        int unsigned error_beat;
        line = pending_line.pop_front();
        void'(pending_due.pop_front());
        error_beat = $urandom_range(BEATS_PER_LINE - 1);
        for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
          beat_valid = 1'b1;
          for (int unsigned w = 0; w < 8; w++) begin
            beat.data[32*w+:32] = memory_word(ADDR_W'(line) * LINE_BYTES + 32 * b + 4 * w);
          end
          beat.last  = (b == BEATS_PER_LINE - 1);
          beat.error = (line == error_line) && (b == error_beat);
          @(posedge clk);
          #0.1;
        end
        beat_valid = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  logic [EYES-1:0][LINE_ADDR_W-1:0] frame_base;
  int unsigned frame_width;
  int unsigned frame_height;
  logic [EYES-1:0][SLICE_W:0] error_row;

  function automatic slv_ray_t expected_point(int eye, int unsigned row, int unsigned point);
    int unsigned points;
    int unsigned pitch;
    logic [ADDR_W-1:0] address;
    slv_ray_t value;
    points  = frame_width / 32 + 1;
    pitch   = 128 * ((points + 15) / 16);
    address = ADDR_W'(frame_base[eye]) * 128 + ADDR_W'(row * pitch + 8 * point);
    value.x = memory_word(address);
    value.y = memory_word(address + 4);
    if (row == error_row[eye]) value = '0;
    return value;
  endfunction

  // Line reads that belong to the grids of the current frame
  function automatic logic in_frame(logic [LINE_ADDR_W-1:0] line);
    int unsigned row_lines;
    int unsigned rows;
    row_lines = (frame_width / 32 + 1 + 15) / 16;
    rows = frame_height / 32 + 1;
    for (int eye = 0; eye < EYES; eye++) begin
      if (line >= frame_base[eye] && line < frame_base[eye] + rows * row_lines) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------
  task automatic start_frame(int unsigned width, int unsigned height,
                             logic [LINE_ADDR_W-1:0] base_left, logic [LINE_ADDR_W-1:0] base_right);
    @(negedge clk);
    global_cfg.width = COORD_W'(width);
    global_cfg.height = COORD_W'(height);
    global_cfg.grid_base[0] = base_left;
    global_cfg.grid_base[1] = base_right;
    frame_base[0] = base_left;
    frame_base[1] = base_right;
    frame_width = width;
    frame_height = height;
    error_row = '1;
    lines_read = 0;
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
  endtask

  task automatic wait_rows(int eye, int unsigned rows);
    int unsigned guard = 0;
    while (rows_loaded[eye] < rows) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) begin
        $error("eye %0d: rows loaded stuck at %0d, waiting for %0d", eye, rows_loaded[eye], rows);
        errors++;
        return;
      end
    end
  endtask

  // Reads every point of slice k through both ports and compares
  task automatic check_slice(int eye, int unsigned slice);
    int unsigned points;
    points = frame_width / 32 + 1;
    for (int unsigned point = 0; point < points; point++) begin
      @(negedge clk);
      raygen_read[eye]  = 1'b1;
      raygen_slice[eye] = SLICE_W'(slice);
      raygen_point[eye] = GRID_POINT_W'(point);
      binner_read[eye]  = 1'b1;
      binner_slice[eye] = SLICE_W'(slice);
      binner_point[eye] = GRID_POINT_W'(points - 1 - point);
      @(negedge clk);
      raygen_read[eye] = 1'b0;
      binner_read[eye] = 1'b0;
      for (int unsigned row = 0; row < 2; row++) begin
        slv_ray_t want;
        want = expected_point(eye, slice + row, point);
        if (raygen_corner[eye][row] !== want) begin
          $error("eye %0d slice %0d row %0d point %0d: raygen read %h, want %h", eye, slice, row,
                 point, raygen_corner[eye][row], want);
          errors++;
        end
        want = expected_point(eye, slice + row, points - 1 - point);
        if (binner_corner[eye][row] !== want) begin
          $error("eye %0d slice %0d row %0d point %0d: binner read %h, want %h", eye, slice, row,
                 points - 1 - point, binner_corner[eye][row], want);
          errors++;
        end
      end
    end
  endtask

  task automatic finish_slice(int eye);
    @(negedge clk);
    slice_done[eye] = 1'b1;
    @(negedge clk);
    slice_done[eye] = 1'b0;
  endtask

  // Runs a whole frame on both eyes, eyes interleaved
  task automatic run_frame(int unsigned width, int unsigned height,
                           logic [LINE_ADDR_W-1:0] base_left, logic [LINE_ADDR_W-1:0] base_right);
    int unsigned slices;
    int unsigned grid_rows;
    slices = height / 32;
    grid_rows = slices + 1;
    start_frame(width, height, base_left, base_right);
    for (int unsigned slice = 0; slice < slices; slice++) begin
      for (int eye = 0; eye < EYES; eye++) begin
        wait_rows(eye, (slice + 3 < grid_rows) ? slice + 3 : grid_rows);
        repeat (20) @(negedge clk);
        // The ring holds three rows, so no fourth row may arrive early
        if (rows_loaded[eye] > slice + 3) begin
          $error("eye %0d: %0d rows loaded during slice %0d", eye, rows_loaded[eye], slice);
          errors++;
        end
        check_slice(eye, slice);
        finish_slice(eye);
      end
    end
    repeat (200) @(negedge clk);
    if (lines_read != 2 * grid_rows * ((width / 32 + 1 + 15) / 16)) begin
      $error("frame %0dx%0d: %0d line reads, want %0d", width, height, lines_read,
             2 * grid_rows * ((width / 32 + 1 + 15) / 16));
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", cycle)) cycle = 0;
    void'($urandom(cycle));
    cycle = 0;
    global_cfg = '0;
    frame_start = 1'b0;
    slice_done = '0;
    raygen_read = '0;
    raygen_slice = '0;
    raygen_point = '0;
    binner_read = '0;
    binner_slice = '0;
    binner_point = '0;
    error_row = '1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Small display, one line per row
    run_frame(256, 256, 33'h0_0001_0000, 33'h0_0002_0000);

    // New base and width between frames, four lines per row
    run_frame(1920, 1920, 33'h1_2345_0000, 33'h0_0777_0004);

    // Back to the small display with other bases
    ready_percent = 30;
    run_frame(256, 256, 33'h0_0003_0010, 33'h0_0004_0020);

    // An errored read zeroes its row; the AXI read unit counts the error
    begin
      int unsigned pitch_lines;
      pitch_lines = (1024 / 32 + 1 + 15) / 16;
      error_line  = 33'h0_0005_0000 + 4 * pitch_lines + 1;
      start_frame(1024, 256, 33'h0_0005_0000, 33'h0_0006_0000);
      error_row[0] = 4;
      for (int unsigned slice = 0; slice < 8; slice++) begin
        for (int eye = 0; eye < EYES; eye++) begin
          wait_rows(eye, (slice + 3 < 9) ? slice + 3 : 9);
          repeat (20) @(negedge clk);
          check_slice(eye, slice);
          finish_slice(eye);
        end
      end
      repeat (100) @(negedge clk);
      error_line = '1;
    end

    // Frame start with reads still in flight: old beats must be dropped
    ready_percent = 90;
    start_frame(1920, 1920, 33'h0_0008_0000, 33'h0_0009_0000);
    repeat (6) @(negedge clk);
    run_frame(512, 256, 33'h0_000A_0000, 33'h0_000B_0000);

    if (errors == 0) $display("PASS tb_grid_fetch");
    else $display("FAIL tb_grid_fetch: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("FAIL tb_grid_fetch: watchdog");
    $finish;
  end

endmodule
