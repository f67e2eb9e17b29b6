// =============================================================================
// tb_slv_blend.sv : blend and dither against a double-precision model
// =============================================================================

module tb_slv_blend;

  import slv_pkg::*;

  parameter int unsigned LANES_PER_EYE = 4;

  localparam int unsigned QUADS = 6000;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned CHANNELS = 3;
  localparam real ONE16 = 65535.0;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic           [      PIXEL_W-1:0] cdc_eye_background = '0;
  logic                               filter_blend_valid = 1'b0;
  slv_pixel_tag_t                     filter_blend_tag = '0;
  slv_color_t     [LANES_PER_EYE-1:0] filter_blend_color = '0;
  logic                               blend_out_valid;
  slv_pixel_tag_t                     blend_out_tag;
  logic           [      PIXEL_W-1:0] blend_out_pixel;

  always #5 clk = !clk;

  slv_blend #(
      .LANES_PER_EYE(LANES_PER_EYE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cdc_eye_background(cdc_eye_background),
      .filter_blend_valid(filter_blend_valid),
      .filter_blend_tag  (filter_blend_tag),
      .filter_blend_color(filter_blend_color),
      .blend_out_valid   (blend_out_valid),
      .blend_out_tag     (blend_out_tag),
      .blend_out_pixel   (blend_out_pixel)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned cycle;
    slv_pixel_tag_t  tag;
    int              level[CHANNELS];
  } expect_t;

  real held_model[4][CHANNELS];

  function automatic int dither_threshold(input int row, input int col);
    int pattern[4][4] = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};
    return pattern[row%4][col%4];
  endfunction

  // Over from the back, lane order breaking rank ties
  function automatic void blend_model(input slv_color_t color[LANES_PER_EYE],
                                      inout real rgb[CHANNELS]);
    for (int rank = 0; rank < (1 << RANK_W); rank++) begin
      for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
        if (color[lane].hit && (int'(color[lane].rank) == rank)) begin
          real alpha;
          alpha  = real'(color[lane].alpha) / ONE16;
          rgb[0] = real'(color[lane].red) / ONE16 + (1.0 - alpha) * rgb[0];
          rgb[1] = real'(color[lane].green) / ONE16 + (1.0 - alpha) * rgb[1];
          rgb[2] = real'(color[lane].blue) / ONE16 + (1.0 - alpha) * rgb[2];
        end
      end
    end
  endfunction

  function automatic int dither_model(input real value, input int row, input int col);
    real level;
    level = $floor(1023.0 * value + (real'(dither_threshold(row, col)) + 0.5) / 16.0);
    return (level > 1023.0) ? 1023 : int'(level);
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  expect_t         expected             [$];
  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  int unsigned     channels_checked = 0;
  int unsigned     difference_bins      [5];

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && blend_out_valid) begin
      if (expected.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        expect_t item;
        item = expected.pop_front();
        if (cycle - item.cycle != BLEND_LATENCY) begin
          fail($sformatf("latency %0d, expected %0d", cycle - item.cycle, BLEND_LATENCY));
        end
        if (blend_out_tag !== item.tag) begin
          fail($sformatf("tag %h, expected %h", blend_out_tag, item.tag));
        end
        for (int channel = 0; channel < CHANNELS; channel++) begin
          int got;
          int difference;
          got = int'(blend_out_pixel[CHANNEL_W*channel+:CHANNEL_W]);
          difference = (got > item.level[channel]) ? got - item.level[channel]
                                                   : item.level[channel] - got;
          difference_bins[(difference>4)?4 : difference]++;
          channels_checked++;
          if (difference > 3) begin
            fail($sformatf(
                 "channel %0d of (%0d, %0d): %0d, expected %0d",
                 channel,
                 blend_out_tag.col,
                 blend_out_tag.row,
                 got,
                 item.level[channel]
                 ));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [LINEAR_W-1:0] random_fraction();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return '1;
      default: return LINEAR_W'($urandom);
    endcase
  endfunction

  // Distinct ranks for the lanes that hit, colour at most alpha nearly always
  function automatic void random_samples(output slv_color_t color[LANES_PER_EYE]);
    int unsigned hits;
    int          rank_order[4] = '{0, 1, 2, 3};
    rank_order.shuffle();
    hits = $urandom_range(LANES_PER_EYE);
    for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
      color[lane].hit   = 1'b0;
      color[lane].rank  = RANK_W'(rank_order[lane]);
      color[lane].alpha = random_fraction();
      color[lane].red   = LINEAR_W'((longint'(random_fraction()) * color[lane].alpha) / 65535);
      color[lane].green = LINEAR_W'((longint'(random_fraction()) * color[lane].alpha) / 65535);
      color[lane].blue  = LINEAR_W'((longint'(random_fraction()) * color[lane].alpha) / 65535);
      if ($urandom_range(49) == 0) begin
        color[lane].red = random_fraction();
      end
    end
    for (int lane = 0; lane < hits; lane++) begin
      color[$urandom_range(LANES_PER_EYE-1)].hit = 1'b1;
    end
  endfunction

  task automatic drive_pixel(input slv_pixel_tag_t tag, input slv_color_t color[LANES_PER_EYE]);
    real rgb[CHANNELS];
    int quad_pixel;
    quad_pixel = int'(tag.quad_pos);
    if (tag.first_pass) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        rgb[channel] = real'(cdc_eye_background[CHANNEL_W*channel+:CHANNEL_W]) / 1023.0;
      end
    end else begin
      rgb = held_model[quad_pixel];
    end
    blend_model(color, rgb);
    if (tag.last_pass) begin
      expect_t item;
      item.cycle = cycle;
      item.tag   = tag;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        item.level[channel] = dither_model(rgb[channel], int'(tag.row), int'(tag.col));
      end
      expected.push_back(item);
    end else begin
      held_model[quad_pixel] = rgb;
    end
    filter_blend_valid <= 1'b1;
    filter_blend_tag   <= tag;
    for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
      filter_blend_color[lane] <= color[lane];
    end
  endtask

  task automatic idle_cycles(input int unsigned gap_percent);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
      filter_blend_valid <= 1'b0;
      filter_blend_color <= {LANES_PER_EYE{slv_color_t'({$urandom, $urandom, $urandom})}};
    end
  endtask

  task automatic drive_quad(input int unsigned gap_percent, input bit two_pass);
    slv_pixel_tag_t tag;
    slv_color_t     color[LANES_PER_EYE];
    tag.frame = 1'($urandom);
    tag.row   = COORD_W'($urandom_range(2047) * 2);
    tag.col   = COORD_W'($urandom_range(2047) * 2);
    tag.bank  = 1'($urandom);
    for (int pass = 0; pass < (two_pass ? 2 : 1); pass++) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        slv_pixel_tag_t pixel_tag;
        idle_cycles(gap_percent);
        @(negedge clk);
        pixel_tag            = tag;
        pixel_tag.row        = tag.row + COORD_W'(pixel / 2);
        pixel_tag.col        = tag.col + COORD_W'(pixel % 2);
        pixel_tag.quad_pos   = slv_quad_pos_e'(pixel);
        pixel_tag.first_pass = (pass == 0);
        pixel_tag.last_pass  = !two_pass || (pass == 1);
        random_samples(color);
        drive_pixel(pixel_tag, color);
      end
    end
  endtask

  task automatic run_quads(input int unsigned count, input int unsigned gap_percent,
                           input int unsigned two_pass_percent);
    for (int quad = 0; quad < count; quad++) begin
      drive_quad(gap_percent, $urandom_range(99) < two_pass_percent);
    end
    @(negedge clk);
    filter_blend_valid <= 1'b0;
    repeat (BLEND_LATENCY + 2) @(negedge clk);
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < 6; phase++) begin
      cdc_eye_background = (phase == 0) ? '0 : (phase == 1) ? '1 : PIXEL_W'($urandom);
      repeat (2) @(negedge clk);
      run_quads(QUADS / 6, (phase % 2 == 0) ? 0 : 30, (phase < 2) ? 0 : 50);
    end

    // Reset with pixels in flight leaves nothing behind
    for (int pixel = 0; pixel < 3; pixel++) begin
      slv_color_t color[LANES_PER_EYE];
      slv_pixel_tag_t tag;
      tag = '0;
      tag.first_pass = 1'b1;
      tag.last_pass = 1'b1;
      @(negedge clk);
      random_samples(color);
      drive_pixel(tag, color);
    end
    @(negedge clk);
    filter_blend_valid <= 1'b0;
    rst_n = 1'b0;
    expected.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // A pixel in the first cycle out of reset
    begin
      slv_color_t     color[LANES_PER_EYE];
      slv_pixel_tag_t tag;
      tag            = '0;
      tag.first_pass = 1'b1;
      tag.last_pass  = 1'b1;
      random_samples(color);
      drive_pixel(tag, color);
    end
    run_quads(200, 10, 50);

    if (expected.size() != 0) begin
      fail($sformatf("%0d pixels never left the blend", expected.size()));
    end
    $display(
        "tb_slv_blend: %0d lanes, %0d channels, difference 0: %0d, 1: %0d, 2: %0d, 3: %0d, more: %0d",
        LANES_PER_EYE, channels_checked, difference_bins[0], difference_bins[1],
        difference_bins[2], difference_bins[3], difference_bins[4]);
    if (real'(difference_bins[0] + difference_bins[1]) < 0.999 * real'(channels_checked)) begin
      fail("fewer than 99.9% of channels within 1 LSB");
    end
    if (errors == 0) begin
      $display("PASS tb_slv_blend LANES_PER_EYE=%0d", LANES_PER_EYE);
    end else begin
      $display("FAIL tb_slv_blend: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_slv_blend: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
