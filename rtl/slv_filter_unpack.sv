// =============================================================================
// slv_filter_unpack.sv : texel format decode to linear light
// =============================================================================

module slv_filter_unpack
  import slv_pkg::*;
(
    input  logic        [        TEXEL_W-1:0]                      filter_unpack_texel,
    input  slv_format_e                                            filter_unpack_format,
    input  logic                                                   filter_unpack_ignore_alpha,
    output logic        [                2:0][FILTER_LINEAR_W-1:0] unpack_filter_color,
    output logic        [FILTER_LINEAR_W-1:0]                      unpack_filter_alpha
);

  localparam int unsigned CHANNELS = 3;
  localparam int unsigned CODE8_W = 8;
  localparam int unsigned CODE10_W = 10;
  localparam int unsigned ALPHA2_W = 2;
  localparam int unsigned SCALED_W = 26;
  localparam int unsigned SCALE_SHIFT = 6;

  // Codes scaled by 2^24 / 255 and 2^24 / 1023, then rounded off by 2^6
  localparam logic [SCALED_W-1:0] SCALE8 = 26'd65793;
  localparam logic [SCALED_W-1:0] SCALE10 = 26'd16400;
  localparam logic [SCALED_W-1:0] ROUND = 26'd32;

  localparam logic [FILTER_LINEAR_W-1:0] ONE = FILTER_LINEAR_W'(1) << FILTER_FRAC_W;
  localparam logic [3:0][FILTER_LINEAR_W-1:0] ALPHA2_LEVELS = {
    ONE, FILTER_LINEAR_W'(174763), FILTER_LINEAR_W'(87381), FILTER_LINEAR_W'(0)
  };

  function automatic logic [FILTER_LINEAR_W-1:0] scale8(input logic [CODE8_W-1:0] code);
    logic [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(code) * SCALE8 + ROUND;
    return FILTER_LINEAR_W'(scaled >> SCALE_SHIFT);
  endfunction

  function automatic logic [FILTER_LINEAR_W-1:0] scale10(input logic [CODE10_W-1:0] code);
    logic [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(code) * SCALE10 + ROUND;
    return FILTER_LINEAR_W'(scaled >> SCALE_SHIFT);
  endfunction

  // ---------------------------------------------------------------------------
  // sRGB tables
  // ---------------------------------------------------------------------------
  logic [CHANNELS-1:0][FILTER_LINEAR_W-1:0] srgb_filter_linear;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_srgb
    slv_srgb_table u_srgb_table (
        .filter_srgb_code  (filter_unpack_texel[CODE8_W*channel+:CODE8_W]),
        .srgb_filter_linear(srgb_filter_linear[channel])
    );
  end

  // ---------------------------------------------------------------------------
  // Format select
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      unique case (filter_unpack_format)
        FMT_RGBA8_SRGB: unpack_filter_color[channel] = srgb_filter_linear[channel];
        FMT_RGB10A2:
        unpack_filter_color[channel] = scale10(filter_unpack_texel[CODE10_W*channel+:CODE10_W]);
        default:
        unpack_filter_color[channel] = scale8(filter_unpack_texel[CODE8_W*channel+:CODE8_W]);
      endcase
    end

    if (filter_unpack_ignore_alpha) begin
      unpack_filter_alpha = ONE;
    end else if (filter_unpack_format == FMT_RGB10A2) begin
      unpack_filter_alpha = ALPHA2_LEVELS[filter_unpack_texel[TEXEL_W-1-:ALPHA2_W]];
    end else begin
      unpack_filter_alpha = scale8(filter_unpack_texel[TEXEL_W-1-:CODE8_W]);
    end
  end

endmodule
