// =============================================================================
// tb_geom_image_check.sv : lane samples kept inside their layer's image
// =============================================================================

module tb_geom_image_check
  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;
#(
    parameter int EYE = 0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           valid,
    input  slv_pixel_tag_t tag,
    input  slv_sample_t    sample,
    output longint         layer_samples[LAYER_LIMIT]
);

  initial foreach (layer_samples[n]) layer_samples[n] = 0;

  // The layer whose mip chain holds a line, or -1
  function automatic int owner(input slv_tb_cfg cfg, input longint unsigned line);
    longint unsigned first;
    for (int n = 0; n < LAYER_LIMIT; n++) begin
      if (!cfg.layer[n].enable || !cfg.layer[n].eye_mask[EYE]) continue;
      first = cfg.layer[n].tex_base / 128;
      if (line >= first && line < first + texture_lines(
              cfg.layer[n].w0, cfg.layer[n].h0, cfg.layer[n].levels
          ))
        return n;
    end
    return -1;
  endfunction

  function automatic void check(input int row, input int col, input slv_sample_t sample);
    int              frame;
    int              n;
    int              level;
    int              width;
    int              height;
    longint unsigned line;
    longint unsigned wanted;
    slv_tb_cfg       cfg;
    tb_layer_t       layer;

    // Frame of the sample, placed as the scoreboard places it
    frame = (sb.display_line <= row && sb.display_line < sb.timing.height) ? sb.display_frame
        : sb.display_frame + 1;
    if (sb.mode_of(frame) != MODE_PRODUCED || !sb.frame_cfg.exists(frame)) return;
    cfg  = sb.frame_cfg[frame];
    line = longint'(sample.line);
    n    = owner(cfg, line);
    if (n < 0) begin
      sb.error($sformatf(
               "eye %0d pixel (%0d, %0d): sample on line 0x%0h, outside every layer's image",
               EYE,
               col,
               row,
               line
               ), "sample outside every image");
      return;
    end
    layer_samples[n]++;
    layer  = cfg.layer[n];
    level  = int'(sample.level);
    width  = level_width(layer.w0, level);
    height = level_width(layer.h0, level);
    if (level >= layer.levels || int'(sample.x) >= width || int'(sample.y) >= height) begin
      sb.error($sformatf(
               "eye %0d pixel (%0d, %0d) layer %0d: texel (%0d, %0d) of level %0d, image %0d x %0d with %0d levels",
               EYE,
               col,
               row,
               n,
               sample.x,
               sample.y,
               level,
               width,
               height,
               layer.levels
               ), "sample outside its image");
      return;
    end

    // The line must be the one that holds the footprint's first texel
    wanted = texel_address(layer.tex_base, layer.w0, layer.h0, level, int'(sample.x),
                           int'(sample.y)) / 128;
    if (line != wanted || int'(sample.tiles_per_row) != (width + 7) / 8)
      sb.error($sformatf(
               "eye %0d pixel (%0d, %0d) layer %0d: line 0x%0h with %0d tiles per row, expected 0x%0h with %0d for texel (%0d, %0d) of level %0d",
               EYE,
               col,
               row,
               n,
               line,
               sample.tiles_per_row,
               wanted,
               (width + 7) / 8,
               sample.x,
               sample.y,
               level
               ), "sample line off its texel");
  endfunction

  always @(posedge clk) begin
    if (rst_n && valid === 1'b1 && sample.hit === 1'b1 && !sb.core_in_reset)
      check(int'(tag.row), int'(tag.col), sample);
  end

endmodule
