// =============================================================================
// tb_slv_filter.sv : filter against a double-precision model
// =============================================================================

module tb_slv_filter;

  import slv_pkg::*;

  localparam int unsigned SAMPLES = 30000;
  localparam int unsigned WATCHDOG = 200000;
  localparam real LIMIT_LSB = 1.0;
  localparam real FULL_SCALE = 65535.0;
  localparam real WEIGHT_SCALE = 1024.0;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic           fetch_filter_valid = 1'b0;
  slv_pixel_tag_t fetch_filter_tag = '0;
  slv_footprint_t fetch_filter_footprint = '0;
  logic           filter_blend_valid;
  slv_pixel_tag_t filter_blend_tag;
  slv_color_t     filter_blend_color;

  always #5 clk = !clk;

  slv_filter u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fetch_filter_valid    (fetch_filter_valid),
      .fetch_filter_tag      (fetch_filter_tag),
      .fetch_filter_footprint(fetch_filter_footprint),
      .filter_blend_valid    (filter_blend_valid),
      .filter_blend_tag      (filter_blend_tag),
      .filter_blend_color    (filter_blend_color)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned   cycle;
    slv_pixel_tag_t    tag;
    logic              hit;
    logic [RANK_W-1:0] rank;
    real               channel[4];
    int                mode;
  } expect_t;

  function automatic real srgb_decode(input real value);
    if (value <= 0.04045) begin
      return value / 12.92;
    end
    return ((value + 0.055) / 1.055) ** 2.4;
  endfunction

  // Linear RGBA of one texel, premultiplied as the layer asks
  function automatic void texel_model(input logic [TEXEL_W-1:0] texel,
                                      input slv_texture_attr_t attr, output real rgba[4]);
    real alpha;
    for (int channel = 0; channel < 3; channel++) begin
      case (attr.format)
        FMT_RGB10A2: rgba[channel] = real'(texel[10*channel+:10]) / 1023.0;
        FMT_RGBA8_SRGB: rgba[channel] = srgb_decode(real'(texel[8*channel+:8]) / 255.0);
        default: rgba[channel] = real'(texel[8*channel+:8]) / 255.0;
      endcase
    end
    if (attr.ignore_alpha) begin
      alpha = 1.0;
    end else if (attr.format == FMT_RGB10A2) begin
      alpha = real'(texel[31:30]) / 3.0;
    end else begin
      alpha = real'(texel[31:24]) / 255.0;
    end
    if (attr.straight_alpha) begin
      for (int channel = 0; channel < 3; channel++) begin
        rgba[channel] = rgba[channel] * alpha;
      end
    end
    rgba[3] = alpha;
  endfunction

  function automatic void footprint_model(input slv_footprint_t footprint, output real rgba[4]);
    real weight_x;
    real weight_y;
    real weight[4];
    real texel_rgba[4];
    weight_x  = real'(footprint.frac_x) / WEIGHT_SCALE;
    weight_y  = real'(footprint.frac_y) / WEIGHT_SCALE;
    weight[0] = (1.0 - weight_x) * (1.0 - weight_y);
    weight[1] = weight_x * (1.0 - weight_y);
    weight[2] = (1.0 - weight_x) * weight_y;
    weight[3] = weight_x * weight_y;
    rgba      = '{0.0, 0.0, 0.0, 0.0};
    for (int texel = 0; texel < 4; texel++) begin
      texel_model(footprint.texel[texel], footprint.attr, texel_rgba);
      for (int channel = 0; channel < 4; channel++) begin
        rgba[channel] += weight[texel] * texel_rgba[channel];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  expect_t         expected            [ $];
  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  int unsigned     checked = 0;
  real             largest_error = 0.0;
  real             mode_error          [16];
  int unsigned     mode_count          [16];
  int unsigned     error_bins          [ 4];

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && filter_blend_valid) begin
      if (expected.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        expect_t item;
        real     got  [4];
        item   = expected.pop_front();
        got[0] = real'(filter_blend_color.red);
        got[1] = real'(filter_blend_color.green);
        got[2] = real'(filter_blend_color.blue);
        got[3] = real'(filter_blend_color.alpha);
        if (cycle - item.cycle != FILTER_LATENCY) begin
          fail($sformatf("latency %0d, expected %0d", cycle - item.cycle, FILTER_LATENCY));
        end
        if (filter_blend_tag !== item.tag) begin
          fail($sformatf("tag %h, expected %h", filter_blend_tag, item.tag));
        end
        if ((filter_blend_color.hit !== item.hit) || (filter_blend_color.rank !== item.rank)) begin
          fail("hit or rank not passed through");
        end
        for (int channel = 0; channel < 4; channel++) begin
          real difference;
          difference = got[channel] - item.channel[channel] * FULL_SCALE;
          if (difference < 0.0) begin
            difference = -difference;
          end
          if (difference > largest_error) begin
            largest_error = difference;
          end
          if (difference > mode_error[item.mode]) begin
            mode_error[item.mode] = difference;
          end
          error_bins[(difference<0.25)?0 : (difference<0.5)?1 : (difference<=1.0)?2 : 3]++;
          if (difference > LIMIT_LSB) begin
            fail($sformatf(
                 "mode %0d channel %0d: %0d, expected %f",
                 item.mode,
                 channel,
                 int'(got[channel]),
                 item.channel[channel] * FULL_SCALE
                 ));
          end
        end
        mode_count[item.mode]++;
        checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [TEXEL_W-1:0] random_texel();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return '1;
      2: return {8'hFF, 24'($urandom)};
      default: return TEXEL_W'($urandom);
    endcase
  endfunction

  function automatic logic [FRAC_W-1:0] random_fraction();
    case ($urandom_range(
        8
    ))
      0: return '0;
      1: return '1;
      2: return FRAC_W'(512);
      3: return FRAC_W'(1);
      default: return FRAC_W'($urandom);
    endcase
  endfunction

  task automatic drive_sample();
    slv_footprint_t footprint;
    slv_pixel_tag_t tag;
    expect_t        item;
    real            rgba      [4];
    footprint.hit                 = 1'($urandom);
    footprint.attr.format         = slv_format_e'($urandom_range(3));
    footprint.attr.straight_alpha = 1'($urandom);
    footprint.attr.ignore_alpha   = 1'($urandom);
    footprint.rank                = RANK_W'($urandom);
    footprint.frac_x              = random_fraction();
    footprint.frac_y              = random_fraction();
    for (int texel = 0; texel < 4; texel++) begin
      footprint.texel[texel] = random_texel();
    end
    tag = slv_pixel_tag_t'({$urandom, $urandom});
    footprint_model(footprint, rgba);
    item.cycle = cycle;
    item.tag = tag;
    item.hit = footprint.hit;
    item.rank = footprint.rank;
    item.channel = rgba;
    item.mode = {footprint.attr.format, footprint.attr.straight_alpha, footprint.attr.ignore_alpha};
    expected.push_back(item);
    fetch_filter_valid     <= 1'b1;
    fetch_filter_tag       <= tag;
    fetch_filter_footprint <= footprint;
  endtask

  task automatic run_samples(input int unsigned count, input int unsigned valid_percent);
    int unsigned sent = 0;
    while (sent < count) begin
      @(negedge clk);
      if ($urandom_range(99) < valid_percent) begin
        drive_sample();
        sent++;
      end else begin
        fetch_filter_valid     <= 1'b0;
        fetch_filter_footprint <= slv_footprint_t'({5{$urandom}});
      end
    end
    @(negedge clk);
    fetch_filter_valid <= 1'b0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_samples(SAMPLES / 2, 100);
    run_samples(SAMPLES / 4, 60);

    // Reset with samples in flight drops them all
    @(negedge clk);
    drive_sample();
    @(negedge clk);
    drive_sample();
    @(negedge clk);
    fetch_filter_valid <= 1'b0;
    rst_n = 1'b0;
    expected.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // A sample in the first cycle out of reset
    drive_sample();
    run_samples(SAMPLES / 4, 85);
    repeat (FILTER_LATENCY + 2) @(negedge clk);

    if (expected.size() != 0) begin
      fail($sformatf("%0d samples never left the filter", expected.size()));
    end
    $display("tb_slv_filter: largest error %f LSB over %0d samples", largest_error, checked);
    $display("tb_slv_filter: error histogram <0.25 %0d, <0.5 %0d, <=1 %0d, >1 %0d", error_bins[0],
             error_bins[1], error_bins[2], error_bins[3]);
    for (int mode = 0; mode < 16; mode++) begin
      $display("tb_slv_filter: format %0d straight %0d ignore %0d: %0d samples, largest error %f",
               mode >> 2, (mode >> 1) & 1, mode & 1, mode_count[mode], mode_error[mode]);
      if (mode_count[mode] == 0) begin
        fail($sformatf("mode %0d never tested", mode));
      end
    end
    if (errors == 0) begin
      $display("PASS tb_slv_filter");
    end else begin
      $display("FAIL tb_slv_filter: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_slv_filter: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

  // Filter output is quiet while in reset
  always @(posedge clk) begin
    if (!rst_n && filter_blend_valid) begin
      fail("valid during reset");
    end
  end

endmodule
