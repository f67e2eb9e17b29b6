// =============================================================================
// slv_cfg_levels.sv : mip level line offsets of every layer
// =============================================================================

module slv_cfg_levels
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             take_levels_start,
    input  logic             [MAX_LAYERS-1:0][TEX_DIM_W-1:0] take_levels_width,
    input  logic             [MAX_LAYERS-1:0][TEX_DIM_W-1:0] take_levels_height,
    output logic                                             levels_take_done,
    output slv_level_table_t                                 levels_core_table
);

  localparam int unsigned TILES_W = TEX_DIM_W - 2;
  localparam int unsigned ROWS_W = TEX_DIM_W - 1;
  localparam logic [LEVEL_W-1:0] LAST_LEVEL = LEVEL_W'(LEVEL_LIMIT - 1);
  localparam logic [LAYER_W-1:0] LAST_LAYER = LAYER_W'(MAX_LAYERS - 1);
  localparam logic [TEX_DIM_W-1:0] DIM_ONE = TEX_DIM_W'(1);
  localparam int unsigned INDEX_W = (MAX_LAYERS > 1) ? $clog2(MAX_LAYERS) : 1;

  // ---------------------------------------------------------------------------
  // Stage 0: level dimensions, one level per cycle
  // ---------------------------------------------------------------------------
  // Each level is the previous one halved and held at one texel, which gives
  // max(1, W0 >> L) without a barrel shifter.
  logic                 valid_s0;
  logic [  LAYER_W-1:0] layer_s0;
  logic [  LEVEL_W-1:0] level_s0;
  logic [TEX_DIM_W-1:0] width_s0;
  logic [TEX_DIM_W-1:0] height_s0;
  logic                 last_s0;
  logic                 layer_end_s0;
  logic                 advance_s0;
  logic [  LAYER_W-1:0] next_layer_s0;
  logic [  INDEX_W-1:0] load_index_s0;
  logic [TEX_DIM_W-1:0] load_width_s0;
  logic [TEX_DIM_W-1:0] load_height_s0;
  logic [TEX_DIM_W-1:0] half_width_s0;
  logic [TEX_DIM_W-1:0] half_height_s0;

  assign layer_end_s0 = (level_s0 == LAST_LEVEL);
  assign last_s0 = layer_end_s0 && (layer_s0 == LAST_LAYER);
  assign advance_s0 = take_levels_start || valid_s0;
  assign next_layer_s0 = take_levels_start ? '0 : layer_s0 + LAYER_W'(1);

  // The index past the last layer is loaded once as the pipeline empties
  assign load_index_s0 = ({1'b0, next_layer_s0} < (LAYER_W + 1)'(MAX_LAYERS)) ? next_layer_s0[INDEX_W-1:0] : '0;

  always_comb begin
    load_width_s0  = take_levels_width[load_index_s0];
    load_height_s0 = take_levels_height[load_index_s0];
    if (load_width_s0 == '0) begin
      load_width_s0 = DIM_ONE;
    end
    if (load_height_s0 == '0) begin
      load_height_s0 = DIM_ONE;
    end
    half_width_s0  = (width_s0 > DIM_ONE) ? (width_s0 >> 1) : DIM_ONE;
    half_height_s0 = (height_s0 > DIM_ONE) ? (height_s0 >> 1) : DIM_ONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      layer_s0 <= '0;
      level_s0 <= '0;
    end else if (advance_s0) begin
      valid_s0 <= take_levels_start || !last_s0;
      if (take_levels_start || layer_end_s0) begin
        layer_s0 <= next_layer_s0;
        level_s0 <= '0;
      end else begin
        level_s0 <= level_s0 + LEVEL_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance_s0) begin
      if (take_levels_start || layer_end_s0) begin
        width_s0  <= load_width_s0;
        height_s0 <= load_height_s0;
      end else begin
        width_s0  <= half_width_s0;
        height_s0 <= half_height_s0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: tiles per row and tile rows
  // ---------------------------------------------------------------------------
  logic               valid_s1;
  logic               last_s1;
  logic [LAYER_W-1:0] layer_s1;
  logic [LEVEL_W-1:0] level_s1;
  logic [TILES_W-1:0] tiles_s1;
  logic [ ROWS_W-1:0] rows_s1;
  logic [TEX_DIM_W:0] width_round_s0;
  logic [TEX_DIM_W:0] height_round_s0;

  assign width_round_s0  = {1'b0, width_s0} + (TEX_DIM_W + 1)'(7);
  assign height_round_s0 = {1'b0, height_s0} + (TEX_DIM_W + 1)'(3);

  logic unused_round_bits;

  assign unused_round_bits = ^{width_round_s0[2:0], height_round_s0[1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
      last_s1  <= valid_s0 && last_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      layer_s1 <= layer_s0;
      level_s1 <= level_s0;
      tiles_s1 <= width_round_s0[3+:TILES_W];
      rows_s1  <= height_round_s0[2+:ROWS_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: lines in the level
  // ---------------------------------------------------------------------------
  logic                      valid_s2;
  logic                      last_s2;
  logic [       LAYER_W-1:0] layer_s2;
  logic [       LEVEL_W-1:0] level_s2;
  logic [LEVEL_OFFSET_W-1:0] lines_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      last_s2  <= last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      layer_s2 <= layer_s1;
      level_s2 <= level_s1;
      lines_s2 <= LEVEL_OFFSET_W'(tiles_s1 * rows_s1);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: running offset and table write
  // ---------------------------------------------------------------------------
  logic [LEVEL_OFFSET_W-1:0]                                      offset_s2;
  logic [LEVEL_OFFSET_W-1:0]                                      running_q;
  logic [    MAX_LAYERS-1:0][LEVEL_LIMIT-1:0][LEVEL_OFFSET_W-1:0] table_q;

  assign offset_s2 = (level_s2 == '0) ? '0 : running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else if (valid_s2) begin
      running_q <= offset_s2 + lines_s2;
    end
  end

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_layer
    for (genvar level = 0; level < LEVEL_LIMIT; level++) begin : g_level
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          table_q[layer][level] <= '0;
        end else if (valid_s2 && (layer_s2 == LAYER_W'(layer)) && (level_s2 == LEVEL_W'(level))) begin
          table_q[layer][level] <= offset_s2;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      levels_take_done <= 1'b0;
    end else begin
      levels_take_done <= valid_s2 && last_s2;
    end
  end

  always_comb begin
    levels_core_table = '0;
    levels_core_table[MAX_LAYERS-1:0] = table_q;
  end

endmodule
