// =============================================================================
// tb_slv_blend_bright.sv : blend of bright additive samples over two passes
// =============================================================================

module tb_slv_blend_bright;

  import slv_pkg::*;

  parameter int unsigned LANES_PER_EYE = 4;

  localparam int unsigned QUADS = 1500;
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
  // Reference: over operator in reals, dither and clamp of the output
  // ---------------------------------------------------------------------------
  typedef struct {
    slv_pixel_tag_t tag;
    int             level[CHANNELS];
    bit             above_one;
  } expect_t;

  real held_model[4][CHANNELS];

  function automatic int dither_model(real value, int row, int col);
    int  pattern[4][4] = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};
    real level;
    level = $floor(1023.0 * value + (real'(pattern[row%4][col%4]) + 0.5) / 16.0);
    return (level > 1023.0) ? 1023 : int'(level);
  endfunction

  function automatic void blend_model(slv_color_t color[LANES_PER_EYE], inout real rgb[CHANNELS]);
    for (int rank = 0; rank < (1 << RANK_W); rank++) begin
      for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
        if (color[lane].hit && (int'(color[lane].rank) == rank)) begin
          real transmit;
          transmit = 1.0 - real'(color[lane].alpha) / ONE16;
          rgb[0]   = real'(color[lane].red) / ONE16 + transmit * rgb[0];
          rgb[1]   = real'(color[lane].green) / ONE16 + transmit * rgb[1];
          rgb[2]   = real'(color[lane].blue) / ONE16 + transmit * rgb[2];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  expect_t     expected             [$];
  int unsigned errors = 0;
  int unsigned channels_checked = 0;
  int unsigned channels_near = 0;
  int unsigned pixels_above_one = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, what);
  endtask

  always @(posedge clk) begin
    if (rst_n && blend_out_valid) begin
      if (expected.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        expect_t item;
        item = expected.pop_front();
        if (blend_out_tag !== item.tag)
          fail($sformatf("tag %h, expected %h", blend_out_tag, item.tag));
        if (item.above_one) pixels_above_one++;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          int got;
          int difference;
          got = int'(blend_out_pixel[CHANNEL_W*channel+:CHANNEL_W]);
          difference = (got > item.level[channel]) ? got - item.level[channel]
                                                   : item.level[channel] - got;
          channels_checked++;
          if (difference <= 1) channels_near++;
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
  // Premultiplied samples brighter than their alpha, as an additive layer gives
  function automatic slv_color_t bright_sample(int rank, bit additive);
    slv_color_t color;
    color.hit   = 1'b1;
    color.rank  = RANK_W'(rank);
    color.alpha = additive ? LINEAR_W'($urandom_range(4095)) : LINEAR_W'($urandom);
    color.red   = additive ? LINEAR_W'($urandom_range(65535, 40000)) : LINEAR_W'($urandom);
    color.green = additive ? LINEAR_W'($urandom_range(65535, 40000)) : LINEAR_W'($urandom);
    color.blue  = additive ? '1 : LINEAR_W'($urandom);
    return color;
  endfunction

  task automatic drive_pixel(slv_pixel_tag_t tag, slv_color_t color[LANES_PER_EYE]);
    real rgb[CHANNELS];
    if (tag.first_pass) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        rgb[channel] = real'(cdc_eye_background[CHANNEL_W*channel+:CHANNEL_W]) / 1023.0;
      end
    end else begin
      rgb = held_model[int'(tag.quad_pos)];
    end
    blend_model(color, rgb);
    if (tag.last_pass) begin
      expect_t item;
      item.tag       = tag;
      item.above_one = 1'b0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        item.level[channel] = dither_model(rgb[channel], int'(tag.row), int'(tag.col));
        if (rgb[channel] > 1.0) item.above_one = 1'b1;
      end
      expected.push_back(item);
    end else begin
      held_model[int'(tag.quad_pos)] = rgb;
    end
    filter_blend_valid <= 1'b1;
    filter_blend_tag   <= tag;
    for (int lane = 0; lane < LANES_PER_EYE; lane++) filter_blend_color[lane] <= color[lane];
  endtask

  // Two passes of a quad, every lane hit in both
  task automatic drive_quad(int unsigned additive_percent);
    slv_pixel_tag_t tag;
    tag       = '0;
    tag.frame = 1'($urandom);
    tag.row   = COORD_W'($urandom_range(2047) * 2);
    tag.col   = COORD_W'($urandom_range(2047) * 2);
    tag.bank  = 1'($urandom);
    for (int pass = 0; pass < 2; pass++) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        slv_pixel_tag_t pixel_tag;
        slv_color_t     color     [LANES_PER_EYE];
        int             rank_order[            4] = '{0, 1, 2, 3};
        rank_order.shuffle();
        @(negedge clk);
        pixel_tag            = tag;
        pixel_tag.row        = tag.row + COORD_W'(pixel / 2);
        pixel_tag.col        = tag.col + COORD_W'(pixel % 2);
        pixel_tag.quad_pos   = slv_quad_pos_e'(pixel);
        pixel_tag.first_pass = (pass == 0);
        pixel_tag.last_pass  = (pass == 1);
        for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
          color[lane] = bright_sample(rank_order[lane], $urandom_range(99) < additive_percent);
        end
        drive_pixel(pixel_tag, color);
      end
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      cdc_eye_background = (phase == 0) ? '1 : (phase == 1) ? '0 : PIXEL_W'($urandom);
      @(negedge clk);
      for (int quad = 0; quad < QUADS / 3; quad++) drive_quad((phase == 0) ? 100 : 70);
      @(negedge clk);
      filter_blend_valid <= 1'b0;
      repeat (BLEND_LATENCY + 2) @(negedge clk);
    end

    if (expected.size() != 0) fail($sformatf("%0d pixels never left the blend", expected.size()));
    if (pixels_above_one == 0) fail("no pixel went above full scale");
    if (real'(channels_near) < 0.999 * real'(channels_checked)) begin
      fail("fewer than 99.9% of channels within 1 LSB");
    end
    $display("tb_slv_blend_bright: %0d channels, %0d within 1 LSB, %0d pixels above full scale",
             channels_checked, channels_near, pixels_above_one);
    if (errors == 0) begin
      $display("PASS tb_slv_blend_bright LANES_PER_EYE=%0d", LANES_PER_EYE);
    end else begin
      $display("FAIL tb_slv_blend_bright: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL tb_slv_blend_bright: watchdog");
    $fatal(1);
  end

endmodule
