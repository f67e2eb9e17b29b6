// =============================================================================
// slv_blend.sv : back-to-front over and dither of one eye
// =============================================================================

module slv_blend
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic           [      PIXEL_W-1:0] cdc_eye_background,
    input  logic                               filter_blend_valid,
    input  slv_pixel_tag_t                     filter_blend_tag,
    input  slv_color_t     [LANES_PER_EYE-1:0] filter_blend_color,
    output logic                               blend_out_valid,
    output slv_pixel_tag_t                     blend_out_tag,
    output logic           [      PIXEL_W-1:0] blend_out_pixel
);

  // The pipeline always has LANE_LIMIT steps, so its latency does not depend on the build
  localparam int unsigned STEPS = LANE_LIMIT;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned QUAD_PIXELS = 4;
  localparam int unsigned FRAC = 18;
  localparam int unsigned FACTOR_W = FRAC + 1;
  localparam int unsigned FACTOR_LOW_W = FACTOR_W / 2;
  localparam int unsigned FACTOR_HIGH_W = FACTOR_W - FACTOR_LOW_W;
  localparam int unsigned COLOR_W = FRAC + 3;
  localparam int unsigned DITHER_W = COLOR_W + CHANNEL_W + 1;
  localparam int unsigned DITHER_SHIFT = FRAC - 5;
  localparam int unsigned OUT_LEVEL_W = DITHER_W - FRAC;
  localparam int unsigned SCALED_W = 26;
  localparam int unsigned SCALE_SHIFT = 6;

  localparam logic [FACTOR_W-1:0] ONE = FACTOR_W'(1) << FRAC;
  localparam logic [COLOR_W-1:0] COLOR_MAX = '1;
  localparam logic [CHANNEL_W-1:0] CHANNEL_MAX = '1;

  // Background codes scaled by 2^24 / 1023, then rounded off by 2^6
  localparam logic [SCALED_W-1:0] SCALE10 = 26'd16400;
  localparam logic [SCALED_W-1:0] ROUND = 26'd32;

  // Ordered dither pattern, indexed [row][column], listed from row 3 and column 3 down
  localparam logic [3:0][3:0][3:0] DITHER = {
    {4'd5, 4'd13, 4'd7, 4'd15},
    {4'd9, 4'd1, 4'd11, 4'd3},
    {4'd6, 4'd14, 4'd4, 4'd12},
    {4'd10, 4'd2, 4'd8, 4'd0}
  };

  typedef struct packed {
    logic [FACTOR_W-1:0]               factor;
    logic [CHANNELS-1:0][FACTOR_W-1:0] color;
  } layer_t;

  typedef struct packed {
    logic [FACTOR_W-1:0]              transmit;
    logic [CHANNELS-1:0][COLOR_W-1:0] color;
  } partial_t;

  // Over product as two partial products, by the high and low bits of the factor
  typedef struct packed {
    logic [FACTOR_HIGH_W+FACTOR_W-1:0]              transmit_high;
    logic [FACTOR_LOW_W+FACTOR_W-1:0]               transmit_low;
    logic [CHANNELS-1:0][FACTOR_HIGH_W+COLOR_W-1:0] color_high;
    logic [CHANNELS-1:0][FACTOR_LOW_W+COLOR_W-1:0]  color_low;
  } split_product_t;

  typedef logic [CHANNELS-1:0][COLOR_W-1:0] color_t;

  // 16-bit fractions have 65535 for one, the pipeline 2^18
  function automatic logic [FACTOR_W-1:0] widen(input logic [LINEAR_W-1:0] value);
    return (FACTOR_W'(value) << 2) + FACTOR_W'(value >> (LINEAR_W - 2));
  endfunction

  // ---------------------------------------------------------------------------
  // Background in linear light
  // ---------------------------------------------------------------------------
  color_t background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        background[channel] <= COLOR_W'((SCALED_W'(cdc_eye_background[CHANNEL_W*channel+:CHANNEL_W])
                                         * SCALE10 + ROUND) >> SCALE_SHIFT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  logic                            valid_s1;
  slv_pixel_tag_t                  tag_s1;
  slv_color_t     [LANE_LIMIT-1:0] color_s1;
  slv_color_t     [LANE_LIMIT-1:0] color_padded;

  // Lanes that the build leaves out never hit
  always_comb begin
    color_padded = '0;
    for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
      color_padded[lane] = filter_blend_color[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= filter_blend_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (filter_blend_valid) begin
      tag_s1   <= filter_blend_tag;
      color_s1 <= color_padded;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: rank order and the back layer
  // ---------------------------------------------------------------------------
  slv_color_t [LANE_LIMIT-1:0] order_blend_color;
  layer_t     [LANE_LIMIT-1:0] layer_next;

  slv_blend_order u_order (
      .blend_order_color(color_s1),
      .order_blend_color(order_blend_color)
  );

  // A sample without a hit is clear, with no colour and a factor of one
  always_comb begin
    for (int slot = 0; slot < LANE_LIMIT; slot++) begin
      layer_next[slot] = '{factor: ONE, color: '0};
      if (order_blend_color[slot].hit) begin
        layer_next[slot].factor   = ONE - widen(order_blend_color[slot].alpha);
        layer_next[slot].color[0] = widen(order_blend_color[slot].red);
        layer_next[slot].color[1] = widen(order_blend_color[slot].green);
        layer_next[slot].color[2] = widen(order_blend_color[slot].blue);
      end
    end
  end

  // Index 0 is stage 2, index k the add stage of step k
  logic           [STEPS-1:0]            valid_add;
  slv_pixel_tag_t [STEPS-1:0]            tag_add;
  partial_t       [STEPS-1:0]            partial_add;
  layer_t         [STEPS-1:0][STEPS-2:0] rest_add;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_add[0] <= 1'b0;
    end else begin
      valid_add[0] <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_add[0]              <= tag_s1;
      partial_add[0].transmit <= layer_next[0].factor;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        partial_add[0].color[channel] <= COLOR_W'(layer_next[0].color[channel]);
      end
      rest_add[0] <= layer_next[LANE_LIMIT-1:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Over steps, a multiply stage and an add stage each
  // ---------------------------------------------------------------------------
  logic           [STEPS-1:1]            valid_multiply;
  slv_pixel_tag_t [STEPS-1:1]            tag_multiply;
  split_product_t [STEPS-1:1]            product_multiply;
  layer_t         [STEPS-1:1][STEPS-2:0] rest_multiply;

  // The multiply stage keeps two partial products, and the add stage sums them
  // with the layer colour in one carry-save add, to keep both stages short.
  for (genvar step = 1; step < STEPS; step++) begin : g_step
    split_product_t product_next;
    partial_t       partial_next;
    layer_t         layer;
    partial_t       partial;

    assign layer   = rest_add[step-1][0];
    assign partial = partial_add[step-1];

    always_comb begin
      product_next.transmit_high = (FACTOR_HIGH_W + FACTOR_W)'(layer.factor[FACTOR_W-1:FACTOR_LOW_W])
          * partial.transmit;
      product_next.transmit_low = (FACTOR_LOW_W + FACTOR_W)'(layer.factor[FACTOR_LOW_W-1:0])
          * partial.transmit;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        product_next.color_high[channel] = (FACTOR_HIGH_W + COLOR_W)'(
            layer.factor[FACTOR_W-1:FACTOR_LOW_W]) * partial.color[channel];
        product_next.color_low[channel] = (FACTOR_LOW_W + COLOR_W)'(
            layer.factor[FACTOR_LOW_W-1:0]) * partial.color[channel];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_multiply[step] <= 1'b0;
      end else begin
        valid_multiply[step] <= valid_add[step-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_add[step-1]) begin
        tag_multiply[step]     <= tag_add[step-1];
        product_multiply[step] <= product_next;
        rest_multiply[step]    <= rest_add[step-1];
      end
    end

    // The colour enters above the dropped fraction, so the truncation is unchanged
    always_comb begin
      logic [2*FACTOR_W-1:0] transmit_sum;
      transmit_sum = ((2 * FACTOR_W)'(product_multiply[step].transmit_high) << FACTOR_LOW_W)
          + (2 * FACTOR_W)'(product_multiply[step].transmit_low);
      partial_next.transmit = FACTOR_W'(transmit_sum >> FRAC);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [COLOR_W+FRAC-1:0] color_sum;
        color_sum = ((COLOR_W + FRAC)'(product_multiply[step].color_high[channel]) << FACTOR_LOW_W)
            + (COLOR_W + FRAC)'(product_multiply[step].color_low[channel])
            + ((COLOR_W + FRAC)'(rest_multiply[step][0].color[channel]) << FRAC);
        partial_next.color[channel] = COLOR_W'(color_sum >> FRAC);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_add[step] <= 1'b0;
      end else begin
        valid_add[step] <= valid_multiply[step];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_multiply[step]) begin
        tag_add[step]     <= tag_multiply[step];
        partial_add[step] <= partial_next;
        rest_add[step]    <= {layer_t'('0), rest_multiply[step][STEPS-2:1]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: transmitted part of the base colour
  // ---------------------------------------------------------------------------
  color_t [QUAD_PIXELS-1:0] held;
  color_t                   base;
  color_t                   base_product_next;

  // A second pass lands on the colour its first pass left
  always_comb begin
    base = tag_add[STEPS-1].first_pass ? background : held[tag_add[STEPS-1].quad_pos];
    for (int channel = 0; channel < CHANNELS; channel++) begin
      base_product_next[channel] = COLOR_W'(((FACTOR_W + COLOR_W)'(partial_add[STEPS-1].transmit)
                                             * base[channel]) >> FRAC);
    end
  end

  logic           valid_s9;
  slv_pixel_tag_t tag_s9;
  color_t         front_s9;
  color_t         base_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_add[STEPS-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_add[STEPS-1]) begin
      tag_s9   <= tag_add[STEPS-1];
      front_s9 <= partial_add[STEPS-1].color;
      base_s9  <= base_product_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: final colour, held after a first pass
  // ---------------------------------------------------------------------------
  color_t         color_next;
  logic           valid_s10;
  slv_pixel_tag_t tag_s10;
  color_t         color_s10;
  logic           hold_s9;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [COLOR_W:0] sum;
      sum                 = (COLOR_W + 1)'(front_s9[channel]) + (COLOR_W + 1)'(base_s9[channel]);
      color_next[channel] = sum[COLOR_W] ? COLOR_MAX : sum[COLOR_W-1:0];
    end
  end

  assign hold_s9 = valid_s9 && !tag_s9.last_pass;

  for (genvar pixel = 0; pixel < QUAD_PIXELS; pixel++) begin : g_held
    always_ff @(posedge clk) begin
      if (hold_s9 && (tag_s9.quad_pos == slv_quad_pos_e'(pixel))) begin
        held[pixel] <= color_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9 && tag_s9.last_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9 && tag_s9.last_pass) begin
      tag_s10   <= tag_s9;
      color_s10 <= color_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 11: ordered dither
  // ---------------------------------------------------------------------------
  logic [CHANNELS-1:0][OUT_LEVEL_W-1:0] level_next;
  logic [         3:0]                  threshold;

  // Adds (threshold + 1/2) / 16 of an output step to 1023 times the colour
  always_comb begin
    threshold = DITHER[tag_s10.row[1:0]][tag_s10.col[1:0]];
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [DITHER_W-1:0] scaled;
      scaled = (DITHER_W'(color_s10[channel]) << CHANNEL_W) - DITHER_W'(color_s10[channel])
          + (DITHER_W'({threshold, 1'b1}) << DITHER_SHIFT);
      level_next[channel] = OUT_LEVEL_W'(scaled >> FRAC);
    end
  end

  logic                                           valid_s11;
  slv_pixel_tag_t                                 tag_s11;
  logic           [CHANNELS-1:0][OUT_LEVEL_W-1:0] level_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
    end else begin
      valid_s11 <= valid_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      tag_s11   <= tag_s10;
      level_s11 <= level_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 12: clamp and pack
  // ---------------------------------------------------------------------------
  logic [PIXEL_W-1:0] pixel_next;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      pixel_next[CHANNEL_W*channel+:CHANNEL_W] =
          (level_s11[channel] > OUT_LEVEL_W'(CHANNEL_MAX)) ? CHANNEL_MAX
                                                       : level_s11[channel][CHANNEL_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blend_out_valid <= 1'b0;
    end else begin
      blend_out_valid <= valid_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s11) begin
      blend_out_tag   <= tag_s11;
      blend_out_pixel <= pixel_next;
    end
  end

endmodule
