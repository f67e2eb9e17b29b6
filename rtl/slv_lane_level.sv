// =============================================================================
// slv_lane_level.sv : quad level of detail, texel position, line address
// =============================================================================

module slv_lane_level
  import slv_pkg::*;
  import slv_fp_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input slv_layer_cfg_t   [LAYER_LIMIT-1:0] layer_cfg,
    input slv_level_table_t                   cdc_eye_levels,

    // Selected point of each pixel
    input logic                          point_valid,
    input slv_quad_pos_e                 point_quad_pos,
    input logic            [LAYER_W-1:0] point_layer,
    input logic                          point_cylinder,
    input slv_lane_job_t                 point_job,
    input slv_lane_point_t               point,
    input fp32_t                         point_half_period,

    // Sample, LANE_LEVEL_LATENCY cycles after the point
    output slv_sample_t level_sample
);

  // ---------------------------------------------------------------------------
  // Stage numbers, in cycles from the point
  // ---------------------------------------------------------------------------
  localparam int unsigned S_WRAP = FP_ADD_LATENCY;
  localparam int unsigned S_WRAP_ADD = S_WRAP + 1;
  localparam int unsigned S_SQUARE = S_WRAP_ADD + FP_ADD_LATENCY;
  localparam int unsigned S_LENGTH = S_SQUARE + FP_MUL_LATENCY;
  localparam int unsigned S_DERIVATIVE = S_LENGTH + FP_FMA_LATENCY;
  localparam int unsigned S_COMBINE = S_DERIVATIVE + 1;
  localparam int unsigned S_LOG = S_COMBINE + FP_LOG2_LATENCY;
  localparam int unsigned S_HOLD = S_LOG + 1;

  // The last derivative of a quad issues one cycle after its fourth pixel, and
  // its first pixel came three cycles before that.
  localparam int unsigned S_READ = S_HOLD + 1 + 3;
  localparam int unsigned S_ROUND = S_READ + 1;
  localparam int unsigned S_CLAMP = S_ROUND + 1;
  localparam int unsigned S_TERMS = S_CLAMP + 1;
  localparam int unsigned S_LINE = S_TERMS + 1;
  localparam int unsigned S_OUT = S_LINE + 1;

  localparam int unsigned FIXED_INT_W = TEX_DIM_W + 1;
  localparam int unsigned FIXED_FRAC_W = 20;
  localparam int unsigned FIXED_W = FIXED_INT_W + FIXED_FRAC_W;
  localparam int unsigned POSITION_W = FIXED_W - (FIXED_FRAC_W - FRAC_W);
  localparam int unsigned LOG_INT_W = 9;
  localparam int unsigned LOG_FRAC_W = 8;
  localparam int unsigned LOG_W = LOG_INT_W + LOG_FRAC_W;
  localparam int unsigned ROW_TERM_W = 2 * TILE_ROW_W;

  if (S_OUT != LANE_LEVEL_LATENCY) begin : g_latency_check
    $error("slv_lane_level: pipeline length does not match LANE_LEVEL_LATENCY");
  end

  // ---------------------------------------------------------------------------
  // Pixels of the current quad
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  exists;
    logic  surface;
    fp32_t u;
    fp32_t v;
  } quad_point_t;

  quad_point_t               current;
  quad_point_t               quad_q             [4];
  logic                      quad_cylinder_q;
  logic        [LAYER_W-1:0] quad_layer_q;
  fp32_t                     quad_half_period_q;
  logic                      last_issue_q;

  assign current = '{
          exists: point_valid && point.exists,
          surface: point.surface,
          u: point.u,
          v: point.v
      };

  always_ff @(posedge clk) begin
    if (point_valid) begin
      quad_q[point_quad_pos] <= current;
      if (point_quad_pos == QUAD_BOTTOM_RIGHT) begin
        quad_cylinder_q    <= point_cylinder;
        quad_layer_q       <= point_layer;
        quad_half_period_q <= point_half_period;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_issue_q <= 1'b0;
    end else begin
      last_issue_q <= point_valid && point_quad_pos == QUAD_BOTTOM_RIGHT;
    end
  end

  // ---------------------------------------------------------------------------
  // One derivative per cycle: P1-P0, P2-P0, P3-P2, then P3-P1
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DERIVATIVE_X_TOP    = 2'd0,
    DERIVATIVE_X_BOTTOM = 2'd1,
    DERIVATIVE_Y_LEFT   = 2'd2,
    DERIVATIVE_Y_RIGHT  = 2'd3
  } derivative_e;

  typedef struct packed {
    logic               issue;
    derivative_e        kind;
    logic               found;
    logic               surface;
    logic [LAYER_W-1:0] layer;
  } derivative_slot_t;

  typedef struct packed {
    derivative_slot_t slot;
    logic             cylinder;
    fp32_t            half_period;
  } derivative_info_t;

  quad_point_t      minuend;
  quad_point_t      subtrahend;
  derivative_info_t info_issue;

  always_comb begin
    minuend = current;
    subtrahend = quad_q[QUAD_TOP_LEFT];
    info_issue = '0;
    info_issue.cylinder = point_cylinder;
    info_issue.slot.layer = point_layer;
    info_issue.half_period = point_half_period;
    if (last_issue_q) begin
      minuend = quad_q[QUAD_BOTTOM_RIGHT];
      subtrahend = quad_q[QUAD_TOP_RIGHT];
      info_issue.slot.issue = 1'b1;
      info_issue.slot.kind = DERIVATIVE_Y_RIGHT;
      info_issue.cylinder = quad_cylinder_q;
      info_issue.slot.layer = quad_layer_q;
      info_issue.half_period = quad_half_period_q;
    end else if (point_valid) begin
      case (point_quad_pos)
        QUAD_TOP_RIGHT: begin
          info_issue.slot.issue = 1'b1;
          info_issue.slot.kind  = DERIVATIVE_X_TOP;
        end
        QUAD_BOTTOM_LEFT: begin
          info_issue.slot.issue = 1'b1;
          info_issue.slot.kind  = DERIVATIVE_Y_LEFT;
        end
        QUAD_BOTTOM_RIGHT: begin
          subtrahend = quad_q[QUAD_BOTTOM_LEFT];
          info_issue.slot.issue = 1'b1;
          info_issue.slot.kind = DERIVATIVE_X_BOTTOM;
        end
        default: ;
      endcase
    end
    info_issue.slot.found = minuend.exists && subtrahend.exists &&
        (minuend.surface == subtrahend.surface);
    info_issue.slot.surface = minuend.surface;
  end

  fp32_t            du;
  fp32_t            dv;
  derivative_info_t info_wrap;

  slv_fp_add u_du (
      .clk(clk),
      .en (1'b1),
      .a  (minuend.u),
      .b  ({~subtrahend.u[31], subtrahend.u[30:0]}),
      .y  (du)
  );

  slv_fp_add u_dv (
      .clk(clk),
      .en (1'b1),
      .a  (minuend.v),
      .b  ({~subtrahend.v[31], subtrahend.v[30:0]}),
      .y  (dv)
  );

  slv_lane_pipe #(
      .WIDTH  ($bits(derivative_info_t)),
      .LATENCY(S_WRAP)
  ) u_info_wrap (
      .clk     (clk),
      .in_data (info_issue),
      .out_data(info_wrap)
  );

  // ---------------------------------------------------------------------------
  // Seam wrap of u into (-period / 2, period / 2]
  // ---------------------------------------------------------------------------
  fp32_t period;
  fp32_t wrap_addend;
  fp32_t du_wrapped;
  fp32_t dv_square;
  fp32_t dv_length;
  fp32_t du_square;
  fp32_t length_square;

  assign period = {1'b0, info_wrap.half_period[30:23] + 8'd1, info_wrap.half_period[22:0]};

  always_comb begin
    wrap_addend = '0;
    if (info_wrap.cylinder && fp_less(info_wrap.half_period, du)) begin
      wrap_addend = {1'b1, period[30:0]};
    end else if (info_wrap.cylinder && !fp_less({1'b1, info_wrap.half_period[30:0]}, du)) begin
      wrap_addend = period;
    end
  end

  // The wrap compare and the add's own compare do not fit in one clock
  fp32_t du_q;
  fp32_t wrap_addend_q;

  always_ff @(posedge clk) begin
    du_q          <= du;
    wrap_addend_q <= wrap_addend;
  end

  slv_fp_add u_du_wrapped (
      .clk(clk),
      .en (1'b1),
      .a  (du_q),
      .b  (wrap_addend_q),
      .y  (du_wrapped)
  );

  slv_lane_pipe #(
      .WIDTH  (32),
      .LATENCY(S_LENGTH - S_WRAP)
  ) u_dv_length (
      .clk     (clk),
      .in_data (dv),
      .out_data(dv_length)
  );

  assign dv_square = dv_length;

  slv_fp_mul u_du_square (
      .clk(clk),
      .en (1'b1),
      .a  (du_wrapped),
      .b  (du_wrapped),
      .y  (du_square)
  );

  slv_fp_fma u_length_square (
      .clk(clk),
      .en (1'b1),
      .a  (dv_square),
      .b  (dv_square),
      .c  (du_square),
      .y  (length_square)
  );

  // ---------------------------------------------------------------------------
  // Longer derivative per surface
  // ---------------------------------------------------------------------------
  derivative_slot_t       info_derivative;
  fp32_t                  slot_length_q   [3];
  logic             [2:0] slot_found_q;
  logic             [2:0] slot_surface_q;

  slv_lane_pipe #(
      .WIDTH  ($bits(derivative_slot_t)),
      .LATENCY(S_DERIVATIVE - S_WRAP)
  ) u_info_derivative (
      .clk     (clk),
      .in_data (info_wrap.slot),
      .out_data(info_derivative)
  );

  always_ff @(posedge clk) begin
    if (info_derivative.issue && info_derivative.kind != DERIVATIVE_Y_RIGHT) begin
      slot_length_q[info_derivative.kind]  <= length_square;
      slot_found_q[info_derivative.kind]   <= info_derivative.found;
      slot_surface_q[info_derivative.kind] <= info_derivative.surface;
    end
  end

  fp32_t [3:0] candidate_length;
  logic  [3:0] candidate_found;
  logic  [3:0] candidate_surface;
  fp32_t [1:0] surface_length;
  logic  [1:0] surface_found;
  fp32_t [1:0] combined_length;

  assign candidate_length  = {length_square, slot_length_q[2], slot_length_q[1], slot_length_q[0]};
  assign candidate_found   = {info_derivative.found, slot_found_q};
  assign candidate_surface = {info_derivative.surface, slot_surface_q};

  // x from the top pair, else the bottom, y from the left pair, else the right
  always_comb begin
    for (int surface = 0; surface < 2; surface++) begin
      fp32_t length_x;
      fp32_t length_y;
      logic  found_x;
      logic  found_y;
      found_x  = 1'b1;
      found_y  = 1'b1;
      length_x = '0;
      length_y = '0;
      if (candidate_found[DERIVATIVE_X_TOP] && candidate_surface[DERIVATIVE_X_TOP] == surface[0]) begin
        length_x = candidate_length[DERIVATIVE_X_TOP];
      end else if (candidate_found[DERIVATIVE_X_BOTTOM] &&
                   candidate_surface[DERIVATIVE_X_BOTTOM] == surface[0]) begin
        length_x = candidate_length[DERIVATIVE_X_BOTTOM];
      end else begin
        found_x = 1'b0;
      end
      if (candidate_found[DERIVATIVE_Y_LEFT] && candidate_surface[DERIVATIVE_Y_LEFT] == surface[0]) begin
        length_y = candidate_length[DERIVATIVE_Y_LEFT];
      end else if (candidate_found[DERIVATIVE_Y_RIGHT] &&
                   candidate_surface[DERIVATIVE_Y_RIGHT] == surface[0]) begin
        length_y = candidate_length[DERIVATIVE_Y_RIGHT];
      end else begin
        found_y = 1'b0;
      end
      // Squared lengths are positive, so they order as integers
      surface_length[surface] = (length_x[30:0] > length_y[30:0]) ? length_x : length_y;
      surface_found[surface]  = found_x || found_y;
    end
    combined_length = surface_length;
    if (!surface_found[0]) combined_length[0] = surface_length[1];
    if (!surface_found[1]) combined_length[1] = surface_length[0];
  end

  fp32_t [        1:0] length_combine;
  logic                quad_done_combine;
  logic                quad_done_log;
  logic  [LAYER_W-1:0] layer_combine;
  logic  [LAYER_W-1:0] layer_log;

  always_ff @(posedge clk) begin
    length_combine <= combined_length;
    layer_combine  <= info_derivative.layer;
    layer_log      <= layer_combine;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_done_combine <= 1'b0;
      quad_done_log     <= 1'b0;
    end else begin
      quad_done_combine <= info_derivative.issue && info_derivative.kind == DERIVATIVE_Y_RIGHT;
      quad_done_log     <= quad_done_combine;
    end
  end

  // ---------------------------------------------------------------------------
  // Level per surface, ceil(log2(L) + bias) clamped to the chain
  // ---------------------------------------------------------------------------
  logic signed [     LOG_W-1:0] log_length      [2];
  logic        [   LEVEL_W-1:0] level_count_log;
  logic signed [LOD_BIAS_W-1:0] lod_bias_log;
  logic        [   LEVEL_W-1:0] level_top;
  logic        [   LEVEL_W-1:0] level_hold_q    [2];

  for (genvar surface = 0; surface < 2; surface++) begin : g_log
    slv_fp_log2 #(
        .INT_W (LOG_INT_W),
        .FRAC_W(LOG_FRAC_W)
    ) u_log (
        .clk(clk),
        .en (1'b1),
        .a  (length_combine[surface]),
        .y  (log_length[surface])
    );
  end

  assign level_count_log = layer_cfg[layer_log].levels;
  assign lod_bias_log = layer_cfg[layer_log].lod_bias;
  assign level_top = (level_count_log == '0) ? '0 :
      ((level_count_log > LEVEL_W'(LEVEL_LIMIT)) ? LEVEL_W'(LEVEL_LIMIT - 1) :
       level_count_log - LEVEL_W'(1));

  always_ff @(posedge clk) begin
    if (quad_done_log) begin
      for (int surface = 0; surface < 2; surface++) begin
        logic signed [LOG_W+1:0] lod;
        logic signed [LOG_W+1:0] level_ceil;
        lod = (LOG_W + 2)'(log_length[surface] >>> 1) +
            ((LOG_W + 2)'(lod_bias_log) <<< (LOG_FRAC_W - 4));
        level_ceil = (lod + (LOG_W + 2)'((1 << LOG_FRAC_W) - 1)) >>> LOG_FRAC_W;
        if (level_ceil <= 0) begin
          level_hold_q[surface] <= '0;
        end else if (level_ceil >= (LOG_W + 2)'(level_top)) begin
          level_hold_q[surface] <= level_top;
        end else begin
          level_hold_q[surface] <= LEVEL_W'(level_ceil);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel data to the level read
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               covered;
    logic               surface;
    logic [LAYER_W-1:0] layer;
    slv_lane_job_t      job;
  } pixel_info_t;

  pixel_info_t               pixel_issue;
  pixel_info_t               pixel_read;
  logic signed [FIXED_W-1:0] u_fixed;
  logic signed [FIXED_W-1:0] v_fixed;
  logic signed [FIXED_W-1:0] u_read;
  logic signed [FIXED_W-1:0] v_read;
  // Saturated positions land beyond the edge, where the clamp covers them
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      u_overflow;
  logic                      v_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pixel_issue = '{
          covered: point.covered,
          surface: point.surface,
          layer: point_layer,
          job: point_job
      };

  slv_lane_pipe #(
      .WIDTH  ($bits(pixel_info_t)),
      .LATENCY(S_READ)
  ) u_pixel_read (
      .clk     (clk),
      .in_data (pixel_issue),
      .out_data(pixel_read)
  );

  // Out-of-range points saturate, which the edge clamp then covers
  slv_fp_to_fixed #(
      .INT_W (FIXED_INT_W),
      .FRAC_W(FIXED_FRAC_W)
  ) u_u_fixed (
      .clk     (clk),
      .en      (1'b1),
      .a       (point.u),
      .y       (u_fixed),
      .overflow(u_overflow)
  );

  slv_fp_to_fixed #(
      .INT_W (FIXED_INT_W),
      .FRAC_W(FIXED_FRAC_W)
  ) u_v_fixed (
      .clk     (clk),
      .en      (1'b1),
      .a       (point.v),
      .y       (v_fixed),
      .overflow(v_overflow)
  );

  slv_lane_pipe #(
      .WIDTH  (2 * FIXED_W),
      .LATENCY(S_READ - FP_TO_FIXED_LATENCY)
  ) u_fixed_read (
      .clk     (clk),
      .in_data ({u_fixed, v_fixed}),
      .out_data({u_read, v_read})
  );

  // ---------------------------------------------------------------------------
  // Level read
  // ---------------------------------------------------------------------------
  pixel_info_t               pixel_round;
  logic        [LEVEL_W-1:0] level_round;
  logic signed [FIXED_W-1:0] u_round;
  logic signed [FIXED_W-1:0] v_round;

  always_ff @(posedge clk) begin
    pixel_round <= pixel_read;
    level_round <= level_hold_q[pixel_read.surface];
    u_round     <= u_read;
    v_round     <= v_read;
  end

  // ---------------------------------------------------------------------------
  // Scale to the level, round to FRAC_W fraction bits, level size
  // ---------------------------------------------------------------------------
  localparam int unsigned SHIFT_BASE = FIXED_FRAC_W - FRAC_W;

  logic        [ TEX_DIM_W-1:0] width_round;
  logic        [ TEX_DIM_W-1:0] height_round;
  logic        [ TEX_DIM_W-1:0] width_level;
  logic        [ TEX_DIM_W-1:0] height_level;
  pixel_info_t                  pixel_clamp;
  logic        [   LEVEL_W-1:0] level_clamp;
  logic signed [POSITION_W-1:0] s_x_clamp;
  logic signed [POSITION_W-1:0] s_y_clamp;
  logic        [ TEX_DIM_W-1:0] width_clamp;
  logic        [ TEX_DIM_W-1:0] height_clamp;

  assign width_round = layer_cfg[pixel_round.layer].tex_width;
  assign height_round = layer_cfg[pixel_round.layer].tex_height;
  assign width_level = ((width_round >> level_round) == '0) ? TEX_DIM_W'(1) :
      width_round >> level_round;
  assign height_level = ((height_round >> level_round) == '0) ? TEX_DIM_W'(1) :
      height_round >> level_round;

  // The rounded value fits the position, its top bits only repeat the sign.
  // The shift comes before the add, and the rounding half and the half-texel
  // offset join in one constant, so one adder follows the shifter.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [POSITION_W-1:0] level_position(logic signed [FIXED_W-1:0] value,
                                                                  logic [LEVEL_W-1:0] level);
    logic signed [FIXED_W:0] halves;
    halves = ((FIXED_W + 1)'(value) >>> (SHIFT_BASE - 1 + int'(level))) +
        (FIXED_W + 1)'(1 - (1 << FRAC_W));
    return POSITION_W'(halves >>> 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    pixel_clamp  <= pixel_round;
    level_clamp  <= level_round;
    s_x_clamp    <= level_position(u_round, level_round);
    s_y_clamp    <= level_position(v_round, level_round);
    width_clamp  <= width_level;
    height_clamp <= height_level;
  end

  // ---------------------------------------------------------------------------
  // Edge clamp
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [COORD_W-1:0] texel;
    logic [FRAC_W-1:0]  frac;
  } texel_position_t;

  function automatic texel_position_t clamp_position(logic signed [POSITION_W-1:0] position,
                                                     logic [TEX_DIM_W-1:0] size);
    texel_position_t result;
    logic signed [POSITION_W-FRAC_W-1:0] texel;
    texel = position[POSITION_W-1:FRAC_W];
    result.frac = position[FRAC_W-1:0];
    result.texel = COORD_W'(texel);
    if (texel < 0) begin
      result.texel = '0;
      result.frac  = '0;
    end else if (texel >= $signed({1'b0, size}) - 1) begin
      result.texel = COORD_W'(size - TEX_DIM_W'(1));
      result.frac  = '0;
    end
    return result;
  endfunction

  pixel_info_t                     pixel_terms;
  logic            [  LEVEL_W-1:0] level_terms;
  texel_position_t                 x_terms;
  texel_position_t                 y_terms;
  logic            [TEX_DIM_W-1:0] width_terms;

  always_ff @(posedge clk) begin
    pixel_terms <= pixel_clamp;
    level_terms <= level_clamp;
    x_terms     <= clamp_position(s_x_clamp, width_clamp);
    y_terms     <= clamp_position(s_y_clamp, height_clamp);
    width_terms <= width_clamp;
  end

  // ---------------------------------------------------------------------------
  // Line address terms
  // ---------------------------------------------------------------------------
  logic            [ TILE_ROW_W-1:0] tiles_terms;
  // The surface is used up by the level read
  /* verilator lint_off UNUSEDSIGNAL */
  pixel_info_t                       pixel_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [    LEVEL_W-1:0] level_line;
  texel_position_t                   x_line;
  texel_position_t                   y_line;
  logic            [ TILE_ROW_W-1:0] tiles_line;
  logic            [ ROW_TERM_W-1:0] row_line;
  logic            [LINE_ADDR_W-1:0] base_line;

  assign tiles_terms = TILE_ROW_W'((width_terms + TEX_DIM_W'(7)) >> 3);

  // Levels are clamped below LEVEL_LIMIT, the guard only keeps the read in range
  logic [LEVEL_OFFSET_W-1:0] level_offset_terms;

  assign level_offset_terms = (32'(level_terms) < LEVEL_LIMIT) ?
      cdc_eye_levels[pixel_terms.layer][level_terms] : '0;

  always_ff @(posedge clk) begin
    pixel_line <= pixel_terms;
    level_line <= level_terms;
    x_line <= x_terms;
    y_line <= y_terms;
    tiles_line <= tiles_terms;
    row_line <= ROW_TERM_W'(y_terms.texel >> 2) * ROW_TERM_W'(tiles_terms);
    base_line <= layer_cfg[pixel_terms.layer].tex_base + LINE_ADDR_W'(level_offset_terms);
  end

  // ---------------------------------------------------------------------------
  // Sample
  // ---------------------------------------------------------------------------
  slv_texture_attr_t attr_line;
  logic              enabled_line;

  assign attr_line.format = layer_cfg[pixel_line.layer].format;
  assign attr_line.straight_alpha = layer_cfg[pixel_line.layer].straight_alpha;
  assign attr_line.ignore_alpha = !layer_cfg[pixel_line.layer].use_alpha;
  assign enabled_line = layer_cfg[pixel_line.layer].enable && (32'(pixel_line.layer) < MAX_LAYERS);

  // Pixel valid, reset so that no stale sample leaves after a reset
  logic [S_OUT-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[S_OUT-2:0], point_valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_sample <= '0;
    end else if (valid_q[S_LINE-1]) begin
      level_sample.hit <= pixel_line.covered && pixel_line.job.valid && enabled_line;
      level_sample.attr <= attr_line;
      level_sample.rank <= pixel_line.job.rank;
      level_sample.level <= level_line;
      level_sample.line <= base_line + LINE_ADDR_W'(row_line) + LINE_ADDR_W'(x_line.texel >> 3);
      level_sample.tiles_per_row <= tiles_line;
      level_sample.x <= x_line.texel;
      level_sample.y <= y_line.texel;
      level_sample.frac_x <= x_line.frac;
      level_sample.frac_y <= y_line.frac;
    end else begin
      level_sample <= '0;
    end
  end

endmodule
