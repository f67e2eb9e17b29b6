// =============================================================================
// slv_filter.sv : texel decode and bilinear filter of one lane
// =============================================================================

module slv_filter
  import slv_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           fetch_filter_valid,
    input  slv_pixel_tag_t fetch_filter_tag,
    input  slv_footprint_t fetch_filter_footprint,
    output logic           filter_blend_valid,
    output slv_pixel_tag_t filter_blend_tag,
    output slv_color_t     filter_blend_color
);

  localparam int unsigned TEXELS = 4;
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned ALPHA = 3;
  localparam int unsigned ROWS = 2;
  localparam int unsigned WEIGHT_W = FRAC_W + 1;
  localparam int unsigned ALPHA_LOW_W = FILTER_LINEAR_W / 2;
  localparam int unsigned ALPHA_HIGH_W = FILTER_LINEAR_W - ALPHA_LOW_W;
  localparam int unsigned HIGH_PRODUCT_W = FILTER_LINEAR_W + ALPHA_HIGH_W;
  localparam int unsigned LOW_PRODUCT_W = FILTER_LINEAR_W + ALPHA_LOW_W;
  localparam int unsigned PRODUCT_W = 2 * FILTER_LINEAR_W;
  localparam int unsigned ROW_W = FILTER_LINEAR_W + FRAC_W;
  localparam int unsigned SUM_W = ROW_W + FRAC_W;
  localparam int unsigned SCALED_FRAC_W = 24;
  localparam int unsigned SCALED_W = SCALED_FRAC_W + 1;
  localparam int unsigned OUT_W = SCALED_W + LINEAR_W;

  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1) << FRAC_W;
  localparam logic [OUT_W-1:0] OUT_ROUND = OUT_W'(1) << (SCALED_FRAC_W - 1);
  localparam logic [PRODUCT_W-1:0] PRODUCT_ROUND = PRODUCT_W'(1) << (FILTER_FRAC_W - 1);

  typedef logic [CHANNELS-1:0][FILTER_LINEAR_W-1:0] texel_linear_t;

  typedef struct packed {
    logic              hit;
    logic [RANK_W-1:0] rank;
  } sample_info_t;

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  logic           valid_s1;
  slv_pixel_tag_t tag_s1;
  slv_footprint_t footprint_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= fetch_filter_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_filter_valid) begin
      tag_s1       <= fetch_filter_tag;
      footprint_s1 <= fetch_filter_footprint;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: unpack and decode
  // ---------------------------------------------------------------------------
  texel_linear_t [TEXELS-1:0] unpack_filter_texel;

  for (genvar texel = 0; texel < TEXELS; texel++) begin : g_unpack
    slv_filter_unpack u_unpack (
        .filter_unpack_texel       (footprint_s1.texel[texel]),
        .filter_unpack_format      (footprint_s1.attr.format),
        .filter_unpack_ignore_alpha(footprint_s1.attr.ignore_alpha),
        .unpack_filter_color       (unpack_filter_texel[texel][ALPHA-1:0]),
        .unpack_filter_alpha       (unpack_filter_texel[texel][ALPHA])
    );
  end

  logic                        valid_s2;
  slv_pixel_tag_t              tag_s2;
  sample_info_t                info_s2;
  logic                        premultiply_s2;
  logic           [FRAC_W-1:0] frac_x_s2;
  logic           [FRAC_W-1:0] frac_y_s2;
  texel_linear_t  [TEXELS-1:0] texel_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2         <= tag_s1;
      info_s2        <= '{hit: footprint_s1.hit, rank: footprint_s1.rank};
      frac_x_s2      <= footprint_s1.frac_x;
      frac_y_s2      <= footprint_s1.frac_y;
      premultiply_s2 <= footprint_s1.attr.straight_alpha && !footprint_s1.attr.ignore_alpha;
      texel_s2       <= unpack_filter_texel;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: colour times the two halves of alpha
  // ---------------------------------------------------------------------------
  logic                                                       valid_s3;
  slv_pixel_tag_t                                             tag_s3;
  sample_info_t                                               info_s3;
  logic                                                       premultiply_s3;
  logic           [FRAC_W-1:0]                                frac_x_s3;
  logic           [FRAC_W-1:0]                                frac_y_s3;
  texel_linear_t  [TEXELS-1:0]                                texel_s3;
  logic           [TEXELS-1:0][ALPHA-1:0][HIGH_PRODUCT_W-1:0] product_high_s3;
  logic           [TEXELS-1:0][ALPHA-1:0][ LOW_PRODUCT_W-1:0] product_low_s3;
  logic           [TEXELS-1:0][ALPHA-1:0][HIGH_PRODUCT_W-1:0] product_high_next;
  logic           [TEXELS-1:0][ALPHA-1:0][ LOW_PRODUCT_W-1:0] product_low_next;

  // The product is registered as two partial products to keep the stage short
  always_comb begin
    for (int texel = 0; texel < TEXELS; texel++) begin
      for (int channel = 0; channel < ALPHA; channel++) begin
        product_high_next[texel][channel] = HIGH_PRODUCT_W'(texel_s2[texel][channel])
            * texel_s2[texel][ALPHA][FILTER_LINEAR_W-1:ALPHA_LOW_W];
        product_low_next[texel][channel] = LOW_PRODUCT_W'(texel_s2[texel][channel])
            * texel_s2[texel][ALPHA][ALPHA_LOW_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      tag_s3          <= tag_s2;
      info_s3         <= info_s2;
      premultiply_s3  <= premultiply_s2;
      frac_x_s3       <= frac_x_s2;
      frac_y_s3       <= frac_y_s2;
      texel_s3        <= texel_s2;
      product_high_s3 <= product_high_next;
      product_low_s3  <= product_low_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: sum and round the premultiplied colour
  // ---------------------------------------------------------------------------
  logic                          valid_s4;
  slv_pixel_tag_t                tag_s4;
  sample_info_t                  info_s4;
  texel_linear_t  [  TEXELS-1:0] texel_s4;
  logic           [WEIGHT_W-1:0] weight_left_s4;
  logic           [WEIGHT_W-1:0] weight_right_s4;
  logic           [  FRAC_W-1:0] frac_y_s4;
  texel_linear_t  [  TEXELS-1:0] premultiplied_next;

  always_comb begin
    premultiplied_next = texel_s3;
    for (int texel = 0; texel < TEXELS; texel++) begin
      for (int channel = 0; channel < ALPHA; channel++) begin
        logic [PRODUCT_W-1:0] product;
        product = (PRODUCT_W'(product_high_s3[texel][channel]) << ALPHA_LOW_W)
            + PRODUCT_W'(product_low_s3[texel][channel]) + PRODUCT_ROUND;
        if (premultiply_s3) begin
          premultiplied_next[texel][channel] = FILTER_LINEAR_W'(product >> FILTER_FRAC_W);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      tag_s4 <= tag_s3;
      info_s4 <= info_s3;
      texel_s4 <= premultiplied_next;
      weight_left_s4 <= WEIGHT_ONE - WEIGHT_W'(frac_x_s3);
      weight_right_s4 <= WEIGHT_W'(frac_x_s3);
      frac_y_s4 <= frac_y_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: horizontal weights
  // ---------------------------------------------------------------------------
  logic                                                   valid_s5;
  slv_pixel_tag_t                                         tag_s5;
  sample_info_t                                           info_s5;
  logic           [    ROWS-1:0][CHANNELS-1:0][ROW_W-1:0] row_s5;
  logic           [WEIGHT_W-1:0]                          weight_top_s5;
  logic           [WEIGHT_W-1:0]                          weight_bottom_s5;
  logic           [    ROWS-1:0][CHANNELS-1:0][ROW_W-1:0] row_next;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        row_next[row][channel] = ROW_W'(texel_s4[2*row][channel]) * ROW_W'(weight_left_s4)
            + ROW_W'(texel_s4[2*row+1][channel]) * ROW_W'(weight_right_s4);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      tag_s5 <= tag_s4;
      info_s5 <= info_s4;
      row_s5 <= row_next;
      weight_top_s5 <= WEIGHT_ONE - WEIGHT_W'(frac_y_s4);
      weight_bottom_s5 <= WEIGHT_W'(frac_y_s4);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: vertical weights
  // ---------------------------------------------------------------------------
  logic                                     valid_s6;
  slv_pixel_tag_t                           tag_s6;
  sample_info_t                             info_s6;
  logic           [CHANNELS-1:0][SUM_W-1:0] sum_s6;
  logic           [CHANNELS-1:0][SUM_W-1:0] sum_next;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      sum_next[channel] = SUM_W'(row_s5[0][channel]) * SUM_W'(weight_top_s5)
          + SUM_W'(row_s5[1][channel]) * SUM_W'(weight_bottom_s5);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      tag_s6  <= tag_s5;
      info_s6 <= info_s5;
      sum_s6  <= sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: rescale so that 65535 is one
  // ---------------------------------------------------------------------------
  logic [CHANNELS-1:0][LINEAR_W-1:0] channel_next;

  // The sum has 2^38 for one. Keep 24 fraction bits of it before the stretch,
  // which costs under 0.01 LSB.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [SCALED_W-1:0] scaled;
      logic [   OUT_W-1:0] stretched;
      scaled                = SCALED_W'(sum_s6[channel] >> (SUM_W - SCALED_W));
      stretched             = (OUT_W'(scaled) << LINEAR_W) - OUT_W'(scaled) + OUT_ROUND;
      channel_next[channel] = LINEAR_W'(stretched >> SCALED_FRAC_W);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_blend_valid <= 1'b0;
    end else begin
      filter_blend_valid <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      filter_blend_tag <= tag_s6;
      filter_blend_color <= '{
          hit: info_s6.hit,
          rank: info_s6.rank,
          red: channel_next[0],
          green: channel_next[1],
          blue: channel_next[2],
          alpha: channel_next[ALPHA]
      };
    end
  end

endmodule
