// =============================================================================
// tb_raygen.sv : ray generator against a bilinear and traversal model
// =============================================================================

`timescale 1ns / 1ps

module tb_raygen #(
    parameter int unsigned LANES = 4
);
  import slv_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  slv_global_cfg_t                                 global_cfg;
  logic                                            frame_start;
  logic                                            frame_parity;
  logic                                            abandon;
  logic            [             1:0]              bank_valid;
  logic            [             1:0][SLICE_W-1:0] bank_slice;
  logic            [             1:0][   CELL_W:0] bank_listed;
  logic                                            release_pulse;
  logic                                            release_bank;
  logic                                            list_read;
  logic                                            list_bank;
  logic            [      CELL_W-1:0]              list_cell;
  slv_cell_list_t                                  cell_list;
  logic            [       SLICE_W:0]              rows_loaded;
  logic                                            grid_read;
  logic            [     SLICE_W-1:0]              grid_slice;
  logic            [GRID_POINT_W-1:0]              grid_point;
  slv_ray_t        [             1:0]              grid_corner;
  logic            [             2:0]              credit;
  slv_slot_t                                       slot;
  slv_slot_t                                       skip_slot;
  logic                                            pixel_valid;
  slv_pixel_tag_t                                  pixel_tag;
  slv_ray_t                                        pixel_ray;
  slv_lane_job_t   [       LANES-1:0]              pixel_job;
  logic                                            slice_done;
  logic                                            frame_done;

  slv_raygen #(
      .LANES_PER_EYE(LANES)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cdc_eye_global            (global_cfg),
      .frame_eye_frame_start     (frame_start),
      .frame_eye_frame_parity    (frame_parity),
      .frame_eye_abandon         (abandon),
      .binner_raygen_bank_valid  (bank_valid),
      .binner_raygen_bank_slice  (bank_slice),
      .binner_raygen_bank_listed (bank_listed),
      .raygen_binner_release     (release_pulse),
      .raygen_binner_release_bank(release_bank),
      .raygen_binner_read        (list_read),
      .raygen_binner_bank        (list_bank),
      .raygen_binner_cell        (list_cell),
      .binner_raygen_cell_list   (cell_list),
      .grid_raygen_rows_loaded   (rows_loaded),
      .raygen_grid_read          (grid_read),
      .raygen_grid_slice         (grid_slice),
      .raygen_grid_point         (grid_point),
      .grid_raygen_corner        (grid_corner),
      .fetch_raygen_credit       (credit),
      .out_raygen_slot           (slot),
      .out_raygen_skip_slot      (skip_slot),
      .raygen_lane_valid         (pixel_valid),
      .raygen_lane_tag           (pixel_tag),
      .raygen_lane_ray           (pixel_ray),
      .raygen_lane_job           (pixel_job),
      .raygen_eye_slice_done     (slice_done),
      .raygen_eye_frame_done     (frame_done)
  );

  // ---------------------------------------------------------------------------
  // Scenario knobs
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned width = 256;
  int unsigned height = 256;
  int unsigned frame_id = 0;
  int unsigned drain_percent = 100;
  int unsigned list_period = 8;
  int unsigned two_pass_percent = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Grid point (i, j) of frame f, a smooth lens-like field with noise
  function automatic real grid_x(int unsigned f, int unsigned j, int unsigned i);
    real t;
    t = (real'(i) * 32.0 - real'(width) / 2.0) / 300.0;
    return t * (1.0 + 0.1 * t * t) + 0.001 * real'((i * 7 + j * 13 + f * 5) % 11);
  endfunction

  function automatic real grid_y(int unsigned f, int unsigned j, int unsigned i);
    real t;
    t = (real'(height) / 2.0 - real'(j) * 32.0) / 300.0;
    return t * (1.0 + 0.1 * t * t) + 0.001 * real'((i * 3 + j * 5 + f * 7) % 13);
  endfunction

  // FP32 conversions by hand, because some simulators reinterpret shortreal bits
  function automatic fp32_t to_fp(real value);
    logic [63:0] bits;
    logic [52:0] mantissa;
    logic [23:0] kept;
    logic [28:0] rest;
    int exponent;
    bits = $realtobits(value);
    if (bits[62:52] == '0) return FP32_ZERO;
    exponent = int'(bits[62:52]) - 1023 + 127;
    mantissa = {1'b1, bits[51:0]};
    kept = mantissa[52:29];
    rest = mantissa[28:0];
    if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) kept = kept + 24'd1;
    if (kept == '0) begin
      kept = 24'h80_0000;
      exponent++;
    end
    return {bits[63], 8'(exponent), kept[22:0]};
  endfunction

  function automatic real from_fp(fp32_t value);
    real magnitude;
    int  exponent;
    if (value[30:23] == '0) return 0.0;
    magnitude = 1.0 + real'(value[22:0]) / 8388608.0;
    exponent  = int'(value[30:23]) - 127;
    for (int step = 0; step < exponent; step++) magnitude = magnitude * 2.0;
    for (int step = 0; step > exponent; step--) magnitude = magnitude / 2.0;
    return value[31] ? -magnitude : magnitude;
  endfunction

  // Cell list of (frame, slice, cell)
  function automatic slv_cell_list_t list_of(int unsigned f, int unsigned k, int unsigned c);
    slv_cell_list_t list;
    int unsigned hash;
    hash = (f * 1_000_003 + k * 7919 + c * 104_729) * 2_654_435_761;
    list = '0;
    list.two_pass = ((hash >> 7) % 100) < two_pass_percent;
    for (int pass = 0; pass < 2; pass++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        list.job[pass][lane].valid = hash[pass*LANES+lane];
        list.job[pass][lane].layer = LAYER_W'(hash >> (3 * lane + pass));
        list.job[pass][lane].rank  = RANK_W'(hash >> (5 + lane));
      end
    end
    return list;
  endfunction

  // ---------------------------------------------------------------------------
  // Grid model: rows k and k + 1, next cycle
  // ---------------------------------------------------------------------------
  int unsigned slices_finished = 0;

  always @(posedge clk) begin
    if (grid_read) begin
      if (rows_loaded < grid_slice + 2) begin
        $error("grid read of slice %0d with %0d rows loaded", grid_slice, rows_loaded);
        errors++;
      end
      if (grid_slice + 3 <= slices_finished) begin
        $error("grid read of slice %0d after slice %0d was finished", grid_slice, grid_slice);
        errors++;
      end
      for (int row = 0; row < 2; row++) begin
        grid_corner[row].x <= to_fp(grid_x(frame_id, grid_slice + row, grid_point));
        grid_corner[row].y <= to_fp(grid_y(frame_id, grid_slice + row, grid_point));
      end
    end
  end

  // Rows arrive a while after the ring frees a slot
  always @(posedge clk) begin
    int unsigned target;
    target = slices_finished + 3;
    if (target > height / 32 + 1) target = height / 32 + 1;
    if (rows_loaded < target && ($urandom_range(99) < 5)) rows_loaded <= rows_loaded + 1;
  end

  // ---------------------------------------------------------------------------
  // Binner model: two banks listed a cell every list_period cycles
  // ---------------------------------------------------------------------------
  int unsigned next_slice_to_list = 0;
  int unsigned list_timer = 0;
  logic [1:0] bank_busy = '0;

  always @(posedge clk) begin
    if (list_read) begin
      if (!bank_valid[list_bank] || bank_listed[list_bank] <= list_cell) begin
        $error("cell list read of bank %0d cell %0d before it was listed", list_bank, list_cell);
        errors++;
      end
      cell_list <= list_of(frame_id, bank_slice[list_bank], list_cell);
    end
    if (release_pulse) begin
      if (!bank_valid[release_bank]) begin
        $error("release of bank %0d, which holds no slice", release_bank);
        errors++;
      end
      bank_valid[release_bank] <= 1'b0;
    end
    // Start a new slice in a free bank
    for (int bank = 0; bank < 2; bank++) begin
      if (!bank_valid[bank] && !(release_pulse && release_bank == bank) &&
          next_slice_to_list < height / 32 && (next_slice_to_list % 2) == bank) begin
        bank_valid[bank]   <= 1'b1;
        bank_slice[bank]   <= SLICE_W'(next_slice_to_list);
        bank_listed[bank]  <= '0;
        next_slice_to_list <= next_slice_to_list + 1;
      end
    end
    list_timer <= (list_timer + 1 >= list_period) ? 0 : list_timer + 1;
    if (list_timer == 0) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (bank_valid[bank] && bank_listed[bank] < width / 32) begin
          bank_listed[bank] <= bank_listed[bank] + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Skid model: SKID_PIXELS places, credits return as pixels leave
  // ---------------------------------------------------------------------------
  int unsigned skid_fill = 0;

  always @(posedge clk) begin
    int unsigned drained;
    drained = 0;
    if (skid_fill > 0 && $urandom_range(99) < drain_percent) drained = 1;
    if (pixel_valid && skid_fill - drained >= SKID_PIXELS) begin
      $error("skid buffer overflow");
      errors++;
    end
    skid_fill <= skid_fill + (pixel_valid ? 1 : 0) - drained;
    credit <= 3'(drained);
  end

  // ---------------------------------------------------------------------------
  // Expected pixels
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned row;
    int unsigned col;
    int unsigned position;
    bit          first_pass;
    bit          last_pass;
    int unsigned pass;
    int unsigned slice;
    int unsigned column;
  } pixel_t;

  pixel_t expected[$];
  int unsigned stale_pixels = 0;
  int unsigned first_skipped_row = 0;
  int unsigned pixels_seen = 0;
  int unsigned first_pixel_cycle = 0;
  int unsigned last_pixel_cycle = 0;
  int unsigned last_pixel_of_slice_cycle[64];
  int unsigned slice_done_count = 0;
  int unsigned frame_done_count = 0;
  int unsigned release_count = 0;
  real max_error = 0.0;

  task automatic build_expected();
    expected.delete();
    for (int unsigned k = 0; k < height / 32; k++) begin
      for (int unsigned pair = 0; pair < 16; pair++) begin
        if (32 * k + 2 * pair < first_skipped_row) continue;
        for (int unsigned c = 0; c < width / 32; c++) begin
          slv_cell_list_t list;
          list = list_of(frame_id, k, c);
          for (int unsigned quad = 0; quad < 16; quad++) begin
            for (int unsigned pass = 0; pass < (list.two_pass ? 2 : 1); pass++) begin
              for (int unsigned position = 0; position < 4; position++) begin
                pixel_t pixel;
                pixel.row = 32 * k + 2 * pair + position / 2;
                pixel.col = 32 * c + 2 * quad + position % 2;
                pixel.position = position;
                pixel.first_pass = (pass == 0);
                pixel.last_pass = (pass == (list.two_pass ? 1 : 0));
                pixel.pass = pass;
                pixel.slice = k;
                pixel.column = c;
                expected.push_back(pixel);
              end
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream that overtakes production, and the cells it lets the design drop
  // ---------------------------------------------------------------------------
  bit          stream_moving = 1'b0;
  int unsigned stream_period = 2;
  int unsigned skip_lead_rows = 0;
  int unsigned stream_count = 0;
  int unsigned cells_dropped = 0;
  int          skipping_row = -1;

  always @(negedge clk) begin
    if (stream_moving) begin
      stream_count++;
      if (stream_count >= stream_period) begin
        stream_count = 0;
        if (int'(slot.col) == width - 1) begin
          slot.col = '0;
          slot.row = slot.row + COORD_W'(1);
        end else begin
          slot.col = slot.col + COORD_W'(1);
        end
      end
      skip_slot = slot;
      skip_slot.row = slot.row + COORD_W'(skip_lead_rows);
    end
  end

  function automatic bit slot_after(slv_slot_t position, int unsigned row, int unsigned col);
    return (position.frame == frame_parity) &&
        ((int'(position.row) > row) || ((int'(position.row) == row) && (int'(position.col) > col)));
  endfunction

  // The head cell may be missing if its slots have all passed, or if its pair
  // was skipped whole from its first cell on. The slots only move forward, so
  // their values now allow at least what the design saw when it decided.
  function automatic bit drop_head_cell();
    pixel_t head;
    bit     late;
    bit     skipped;
    head = expected[0];
    if (head.position != 0 || head.col % 32 != 0 || !head.first_pass || head.row % 2 != 0)
      return 1'b0;
    late = slot_after(slot, head.row + 1, head.col + 31);
    skipped = slot_after(skip_slot, head.row, 0) &&
        ((head.column == 0) || (skipping_row == int'(head.row)));
    if (!late && !skipped) return 1'b0;
    if (skipped && head.column == 0) skipping_row = int'(head.row);
    while (expected.size() != 0 && expected[0].row / 2 == head.row / 2 &&
           expected[0].column == head.column && expected[0].slice == head.slice)
    void'(expected.pop_front());
    cells_dropped++;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (slice_done) slice_done_count++;
    if (frame_done) frame_done_count++;
    if (release_pulse) release_count++;
    // Pixels of an interrupted frame may still leave the pipeline
    if (pixel_valid && pixel_tag.frame != frame_parity) begin
      stale_pixels++;
    end else if (pixel_valid) begin
      pixel_t want;
      slv_cell_list_t list;
      real a;
      real b;
      real ray[2];
      int unsigned i;
      int unsigned j;
      if (pixels_seen == 0) first_pixel_cycle = cycle;
      last_pixel_cycle = cycle;
      pixels_seen++;
      while (expected.size() != 0 &&
             (int'(pixel_tag.row) != expected[0].row || int'(pixel_tag.col) != expected[0].col ||
              pixel_tag.first_pass != expected[0].first_pass) && drop_head_cell())
      ;
      if (expected.size() != 0 && expected[0].position == 0 && expected[0].col == 0 &&
          expected[0].first_pass)
        skipping_row = -1;
      if (expected.size() == 0) begin
        $error("unexpected pixel row %0d col %0d", pixel_tag.row, pixel_tag.col);
        errors++;
      end else begin
        want = expected.pop_front();
        last_pixel_of_slice_cycle[want.slice] = cycle;
        if (skipping_row == int'(want.row - want.row % 2)) begin
          $error("cell %0d of the skipped row pair at row %0d issued", want.column, skipping_row);
          errors++;
        end
        if (pixel_tag.row != want.row || pixel_tag.col != want.col ||
            pixel_tag.quad_pos != want.position || pixel_tag.first_pass != want.first_pass ||
            pixel_tag.last_pass != want.last_pass || pixel_tag.bank != want.slice[0] ||
            pixel_tag.frame != frame_parity) begin
          $error(
              "pixel tag row %0d col %0d pos %0d pass %0d/%0d bank %0d, want %0d %0d %0d %0d/%0d %0d",
              pixel_tag.row, pixel_tag.col, pixel_tag.quad_pos, pixel_tag.first_pass,
              pixel_tag.last_pass, pixel_tag.bank, want.row, want.col, want.position,
              want.first_pass, want.last_pass, want.slice[0]);
          errors++;
        end
        list = list_of(frame_id, want.slice, want.column);
        for (int lane = 0; lane < LANES; lane++) begin
          if (pixel_job[lane] !== list.job[want.pass][lane]) begin
            $error("pixel row %0d col %0d lane %0d job %p, want %p", want.row, want.col, lane,
                   pixel_job[lane], list.job[want.pass][lane]);
            errors++;
          end
        end
        // Bilinear reference from section 6.2
        i = want.col / 32;
        j = want.row / 32;
        a = (real'(want.col) - 32.0 * i + 0.5) / 32.0;
        b = (real'(want.row) - 32.0 * j + 0.5) / 32.0;
        ray[0] = (1 - a) * (1 - b) * from_fp(to_fp(grid_x(frame_id, j, i))) +
            a * (1 - b) * from_fp(to_fp(grid_x(frame_id, j, i + 1))) +
            (1 - a) * b * from_fp(to_fp(grid_x(frame_id, j + 1, i))) +
            a * b * from_fp(to_fp(grid_x(frame_id, j + 1, i + 1)));
        ray[1] = (1 - a) * (1 - b) * from_fp(to_fp(grid_y(frame_id, j, i))) +
            a * (1 - b) * from_fp(to_fp(grid_y(frame_id, j, i + 1))) +
            (1 - a) * b * from_fp(to_fp(grid_y(frame_id, j + 1, i))) +
            a * b * from_fp(to_fp(grid_y(frame_id, j + 1, i + 1)));
        for (int axis = 0; axis < 2; axis++) begin
          real got;
          real error;
          got   = from_fp(axis == 0 ? pixel_ray.x : pixel_ray.y);
          error = (got > ray[axis]) ? got - ray[axis] : ray[axis] - got;
          if (error > max_error) max_error = error;
          // Four roundings on values below 4 in magnitude
          if (error > 4.0 * 4.0 * 1.2e-7) begin
            $error("pixel row %0d col %0d axis %0d ray %f, want %f", want.row, want.col, axis, got,
                   ray[axis]);
            errors++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------
  task automatic run_frame(int unsigned frame_width, int unsigned frame_height, bit parity,
                           int unsigned skip_row, int unsigned abandon_after,
                           int unsigned restart_after = 0);
    int unsigned guard;
    int unsigned slices;
    width  = frame_width;
    height = frame_height;
    slices = height / 32;
    frame_id++;
    first_skipped_row = skip_row;
    frame_parity = parity;
    build_expected();
    @(negedge clk);
    global_cfg.width = COORD_W'(width);
    global_cfg.height = COORD_W'(height);
    frame_parity = parity;
    slot.frame = parity;
    slot.row = COORD_W'(skip_row);
    slot.col = (skip_row == 0) ? '0 : COORD_W'(1);
    if (skip_row > 0) slot.row = COORD_W'(skip_row - 1);
    skip_slot = slot;
    skipping_row = -1;
    cells_dropped = 0;
    stream_count = 0;
    rows_loaded = '0;
    bank_valid = '0;
    next_slice_to_list = 0;
    slices_finished = 0;
    slice_done_count = 0;
    frame_done_count = 0;
    release_count = 0;
    pixels_seen = 0;
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    guard = 0;
    while (frame_done_count == 0) begin
      @(negedge clk);
      if (slice_done) slices_finished++;
      guard++;
      if (restart_after != 0 && guard == restart_after) begin
        expected.delete();
        return;
      end
      if (abandon_after != 0 && guard == abandon_after) begin
        abandon = 1'b1;
        @(negedge clk);
        abandon = 1'b0;
      end
      if (guard > 1_000_000) begin
        $error("frame did not finish");
        errors++;
        break;
      end
    end
    repeat (40) @(negedge clk);
    while (expected.size() != 0 && drop_head_cell());
    if (abandon_after == 0) begin
      if (expected.size() != 0) begin
        $error("%0d pixels missing at frame end", expected.size());
        errors++;
      end
      if (slice_done_count != slices || release_count != slices) begin
        $error("%0d slice done and %0d releases, want %0d", slice_done_count, release_count,
               slices);
        errors++;
      end
    end else begin
      // Abandon ends on a quad pass boundary and reports the frame once
      if (pixels_seen % 4 != 0 || slice_done_count == 0) begin
        $error("abandon left %0d pixels and %0d slice done", pixels_seen, slice_done_count);
        errors++;
      end
      expected.delete();
    end
    if (frame_done_count != 1) begin
      $error("%0d frame done pulses", frame_done_count);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    global_cfg = '0;
    frame_start = 1'b0;
    frame_parity = 1'b0;
    abandon = 1'b0;
    slot = '0;
    skip_slot = '0;
    rows_loaded = '0;
    bank_valid = '0;
    bank_slice = '0;
    bank_listed = '0;
    credit = '0;
    cell_list = '0;
    grid_corner = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Full rate, single pass
    run_frame(256, 256, 1'b0, 0, 0);
    $display("rate: %0d pixels in %0d cycles", pixels_seen,
             last_pixel_cycle - first_pixel_cycle + 1);
    if (pixels_seen != 256 * 256) begin
      $error("%0d pixels, want %0d", pixels_seen, 256 * 256);
      errors++;
    end

    // Two passes, slow skid drain, slow binner
    two_pass_percent = 40;
    drain_percent = 60;
    list_period = 40;
    run_frame(512, 128, 1'b1, 0, 0);

    // Row pairs whose first slot has passed are skipped
    drain_percent = 100;
    list_period   = 8;
    run_frame(256, 128, 1'b0, 70, 0);

    // A stream that overtakes a slow producer, with the skip slot four rows
    // ahead of it: late cells and skipped pairs only, never a hole in a row
    drain_percent  = 30;
    stream_period  = 2;
    skip_lead_rows = 4;
    stream_moving  = 1'b1;
    run_frame(256, 128, 1'b1, 0, 0);
    stream_moving = 1'b0;
    $display("overtaken: %0d pixels, %0d cells dropped", pixels_seen, cells_dropped);
    if (cells_dropped == 0 || pixels_seen == 0) begin
      $error("overtaken frame dropped %0d cells and kept %0d pixels", cells_dropped, pixels_seen);
      errors++;
    end
    drain_percent = 100;

    // The same with a binner so slow that some cells of a slice's first row
    // pair are listed only after the pair's first cell was dropped, so that
    // they reach the issue stage in the cycle after they were written
    list_period    = 1200;
    drain_percent  = 50;
    stream_period  = 1;
    skip_lead_rows = 4;
    stream_moving  = 1'b1;
    run_frame(256, 128, 1'b0, 0, 0);
    stream_moving = 1'b0;
    $display("overtaken with a slow binner: %0d pixels, %0d cells dropped", pixels_seen,
             cells_dropped);
    if (cells_dropped == 0 || pixels_seen == 0) begin
      $error("overtaken frame dropped %0d cells and kept %0d pixels", cells_dropped, pixels_seen);
      errors++;
    end
    list_period   = 8;
    drain_percent = 100;
    stream_period = 2;

    // Abandon in mid-frame
    run_frame(256, 256, 1'b1, 0, 20_000);

    // A new frame start in mid-frame, with no abandon, then a whole frame
    run_frame(256, 256, 1'b0, 0, 0, 5_000);
    run_frame(256, 128, 1'b1, 0, 0);
    $display("%0d pixels of the interrupted frame left the pipeline", stale_pixels);

    // A normal frame after the abandon
    two_pass_percent = 20;
    run_frame(1920, 64, 1'b0, 0, 0);

    $display("largest ray error %e", max_error);
    if (errors == 0) $display("PASS tb_raygen");
    else $display("FAIL tb_raygen: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("FAIL tb_raygen: watchdog");
    $finish;
  end

endmodule
