// =============================================================================
// slv_binner_cylinder.sv : corner rays against cylinders, ahead of the cells
// =============================================================================

module slv_binner_cylinder
  import slv_pkg::*;
  import slv_binner_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    // Radius and range test limits of every layer
    input fp32_t  [LAYER_LIMIT-1:0] layer_radius,
    input limit_t [LAYER_LIMIT-1:0] layer_limit,
    input logic                     frame_start,

    // Slice to work on, and the cylinders this eye sees in it
    input logic                   slice_start,
    input logic [LAYER_LIMIT-1:0] cylinders,
    input logic [     CELL_W-1:0] last_cell,
    input logic [       CELL_W:0] cells_done,

    // Transform table, shared, data on the cycle after a granted read
    output logic                     table_request,
    output logic       [LAYER_W-1:0] table_layer,
    input  logic                     table_grant,
    input  slv_mat34_t               table_bound,

    // Grid, shared the same way
    output logic                        grid_request,
    output logic     [GRID_POINT_W-1:0] grid_point,
    input  logic                        grid_grant,
    input  slv_ray_t [             1:0] grid_corner,

    // Cell c needs points c and c + 1
    output logic [ CELL_W+1:0] points_ready,
    input  logic [ CELL_W-1:0] query_cell,
    input  logic [LAYER_W-1:0] query_layer,
    output logic               query_listed
);

  // Flags of eight points are kept, so the work runs up to six cells ahead
  localparam int unsigned RING = 8;
  localparam int unsigned RING_W = $clog2(RING);

  typedef struct packed {
    logic               epoch;
    logic [RING_W-1:0]  slot;
    logic [LAYER_W-1:0] layer;
    logic               point_last;
  } arc_tag_t;

  typedef enum logic [1:0] {
    ARC_IDLE,
    ARC_POINT,
    ARC_WAIT,
    ARC_LAYERS
  } arc_state_e;

  arc_state_e                   state_q;
  logic                         epoch_q;
  logic       [LAYER_LIMIT-1:0] cylinders_q;
  logic       [LAYER_LIMIT-1:0] remaining_q;
  logic       [       CELL_W:0] point_q;
  logic       [       CELL_W:0] last_point_q;
  slv_ray_t   [            1:0] tangent_q;
  logic                         read_pending_q;
  logic       [    LAYER_W-1:0] read_layer_q;
  logic                         last_layer_q;
  logic       [    LAYER_W-1:0] next_layer;
  logic                         point_free;

  always_comb begin
    next_layer = '0;
    for (int layer = LAYER_LIMIT - 1; layer >= 0; layer--) begin
      if (remaining_q[layer]) next_layer = LAYER_W'(layer);
    end
  end

  // Point p reuses the slot of point p - 4, which cell p - 4 has finished with
  assign point_free = point_q < cells_done + (CELL_W + 1)'(RING);

  assign grid_request = (state_q == ARC_POINT) && point_free;
  assign grid_point = GRID_POINT_W'(point_q);
  assign table_request = ((state_q == ARC_WAIT) || (state_q == ARC_LAYERS)) && (|remaining_q);
  assign table_layer = next_layer;

  // ---------------------------------------------------------------------------
  // Point and layer sequence
  // ---------------------------------------------------------------------------
  logic point_done;

  assign point_done = (state_q == ARC_LAYERS) && !(|remaining_q) && !read_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ARC_IDLE;
      epoch_q        <= 1'b0;
      cylinders_q    <= '0;
      remaining_q    <= '0;
      point_q        <= '0;
      last_point_q   <= '0;
      read_pending_q <= 1'b0;
      read_layer_q   <= '0;
      last_layer_q   <= 1'b0;
    end else if (frame_start || slice_start) begin
      state_q        <= (slice_start && (|cylinders)) ? ARC_POINT : ARC_IDLE;
      epoch_q        <= !epoch_q;
      cylinders_q    <= cylinders;
      remaining_q    <= '0;
      point_q        <= '0;
      last_point_q   <= {1'b0, last_cell} + (CELL_W + 1)'(1);
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= table_request && table_grant;
      if (table_request && table_grant) begin
        remaining_q[next_layer] <= 1'b0;
        read_layer_q            <= next_layer;
        last_layer_q            <= (remaining_q & ~(LAYER_LIMIT'(1) << next_layer)) == '0;
      end
      unique case (state_q)
        ARC_IDLE: ;
        ARC_POINT: begin
          if (grid_request && grid_grant) begin
            state_q     <= ARC_WAIT;
            remaining_q <= cylinders_q;
          end
        end
        ARC_WAIT: begin
          state_q <= ARC_LAYERS;
        end
        ARC_LAYERS: begin
          if (point_done) begin
            point_q <= point_q + (CELL_W + 1)'(1);
            state_q <= (point_q == last_point_q) ? ARC_IDLE : ARC_POINT;
          end
        end
        default:  state_q <= ARC_IDLE;
      endcase
    end
  end

  // The layer's radius is taken with the read, for timing
  fp32_t radius_q;

  always_ff @(posedge clk) begin
    if (state_q == ARC_WAIT) begin
      tangent_q <= grid_corner;
    end
    if (table_request && table_grant) begin
      radius_q <= layer_radius[next_layer];
    end
  end

  // ---------------------------------------------------------------------------
  // Corner rays of rows k and k + 1, one layer per clock
  // ---------------------------------------------------------------------------
  arc_tag_t           eval_tag;
  logic               arc_valid;
  arc_tag_t           arc_tag;
  fp32_t        [1:0] arc_angle;
  fp32_t        [1:0] arc_height;
  fp32_t              eye_x;
  fp32_t              eye_z;
  fp32_t              quad_c;
  fp32_t        [2:0] eye_hit;
  fp32_t              radius_squared_hit;
  logic               eye_inside;
  logic               terms_valid;
  // The tangent plane test needs only the layer of the tag
  /* verilator lint_off UNUSEDSIGNAL */
  arc_tag_t           terms_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  plane_terms_t [1:0] arc_terms;
  point_plane_t       arc_plane;

  always_comb begin
    eval_tag            = '0;
    eval_tag.epoch      = epoch_q;
    eval_tag.slot       = RING_W'(point_q);
    eval_tag.layer      = read_layer_q;
    eval_tag.point_last = last_layer_q;
  end

  // The eye terms depend on the layer alone, so both rows share them
  slv_binner_eye u_eye_terms (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_bound          (table_bound),
      .in_radius         (radius_q),
      .eye_x             (eye_x),
      .eye_z             (eye_z),
      .quad_c            (quad_c),
      .eye_hit           (eye_hit),
      .radius_squared_hit(radius_squared_hit),
      .eye_inside        (eye_inside)
  );

  // Both rows run in step, so the upper row's valid and tag stand for the pair
  slv_binner_arc #(
      .TAG_W($bits(arc_tag_t))
  ) u_arc_upper (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (read_pending_q),
      .in_tangent        (tangent_q[0]),
      .in_bound          (table_bound),
      .in_tag            (eval_tag),
      .eye_x             (eye_x),
      .eye_z             (eye_z),
      .quad_c            (quad_c),
      .eye_hit           (eye_hit),
      .radius_squared_hit(radius_squared_hit),
      .out_valid         (arc_valid),
      .out_tag           (arc_tag),
      .out_angle         (arc_angle[0]),
      .out_height        (arc_height[0]),
      .terms_valid       (terms_valid),
      .terms_tag         (terms_tag),
      .terms             (arc_terms[0])
  );

  /* verilator lint_off PINCONNECTEMPTY */
  slv_binner_arc #(
      .TAG_W(1)
  ) u_arc_lower (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (read_pending_q),
      .in_tangent        (tangent_q[1]),
      .in_bound          (table_bound),
      .in_tag            (1'b0),
      .eye_x             (eye_x),
      .eye_z             (eye_z),
      .quad_c            (quad_c),
      .eye_hit           (eye_hit),
      .radius_squared_hit(radius_squared_hit),
      .out_valid         (),
      .out_tag           (),
      .out_angle         (arc_angle[1]),
      .out_height        (arc_height[1]),
      .terms_valid       (),
      .terms_tag         (),
      .terms             (arc_terms[1])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Both rows against the tangent planes of the cells to each side
  slv_binner_plane u_plane (
      .clk        (clk),
      .rst_n      (rst_n),
      .layer_limit(layer_limit),
      .in_valid   (terms_valid),
      .in_layer   (terms_tag.layer),
      .in_terms   (arc_terms),
      .out_flags  (arc_plane)
  );

  // ---------------------------------------------------------------------------
  // Flags against the layer's limits
  // ---------------------------------------------------------------------------
  localparam fp32_t HALF_PI = 32'h3FC9_0FDB;

  limit_t             arc_limit;
  arc_flags_t   [1:0] arc_flags;
  logic               flags_valid_q;
  arc_tag_t           flags_tag_q;
  arc_flags_t   [1:0] flags_new_q;
  point_plane_t       plane_new_q;

  assign arc_limit = layer_limit[arc_tag.layer];

  for (genvar row = 0; row < 2; row++) begin : g_flags
    assign arc_flags[row].eye_inside = eye_inside;
    assign arc_flags[row].right      = greater(arc_angle[row], arc_limit.angle);
    assign arc_flags[row].left       = greater(negate(arc_limit.angle), arc_angle[row]);
    assign arc_flags[row].back_right = greater(arc_angle[row], HALF_PI);
    assign arc_flags[row].back_left  = greater(negate(HALF_PI), arc_angle[row]);
    assign arc_flags[row].above      = greater(arc_height[row], arc_limit.height);
    assign arc_flags[row].below      = greater(negate(arc_limit.height), arc_height[row]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q <= 1'b0;
    end else begin
      flags_valid_q <= arc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arc_valid) begin
      flags_tag_q <= arc_tag;
      flags_new_q <= arc_flags;
      plane_new_q <= arc_plane;
    end
  end

  // ---------------------------------------------------------------------------
  // Flags by point slot, layer and row
  // ---------------------------------------------------------------------------
  arc_flags_t   [RING-1:0][LAYER_LIMIT-1:0][1:0] flags_q;
  point_plane_t [RING-1:0][LAYER_LIMIT-1:0]      plane_q;
  logic                                          arc_current;

  assign arc_current = flags_valid_q && (flags_tag_q.epoch == epoch_q);

  always_ff @(posedge clk) begin
    if (arc_current) begin
      flags_q[flags_tag_q.slot][flags_tag_q.layer] <= flags_new_q;
      plane_q[flags_tag_q.slot][flags_tag_q.layer] <= plane_new_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      points_ready <= '0;
    end else if (frame_start || slice_start) begin
      points_ready <= '0;
    end else if (arc_current && flags_tag_q.point_last) begin
      points_ready <= points_ready + (CELL_W + 2)'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Range test of one cell against one cylinder
  // ---------------------------------------------------------------------------
  // Angles wrap at the back of the arc, so a cell whose corners straddle it
  // overlaps the arc only through a corner inside it. Heights between the
  // corner rays can pass the corners' range, so the corners' crossings of the
  // plane that touches the cylinder at corner 0's hit bound them as well.
  arc_flags_t   [3:0] corner;
  plane_flags_t [3:1] crossing;
  logic               straddle;
  logic               edge_on;
  logic               angle_overlap;
  logic               height_overlap;
  logic         [3:0] inside_arc;

  always_comb begin
    corner[0]   = flags_q[RING_W'(query_cell)][query_layer][0];
    corner[1]   = flags_q[RING_W'(query_cell)][query_layer][1];
    corner[2]   = flags_q[RING_W'(query_cell+CELL_W'(1))][query_layer][0];
    corner[3]   = flags_q[RING_W'(query_cell+CELL_W'(1))][query_layer][1];
    crossing[1] = plane_q[RING_W'(query_cell)][query_layer].own_lower;
    crossing[2] = plane_q[RING_W'(query_cell+CELL_W'(1))][query_layer].left_upper;
    crossing[3] = plane_q[RING_W'(query_cell+CELL_W'(1))][query_layer].left_lower;
    for (int index = 0; index < 4; index++) begin
      inside_arc[index] = !corner[index].right && !corner[index].left;
    end
    straddle = (corner[0].back_right || corner[1].back_right || corner[2].back_right ||
                corner[3].back_right) &&
               (corner[0].back_left || corner[1].back_left || corner[2].back_left ||
                corner[3].back_left);
    if (straddle) begin
      angle_overlap = |inside_arc;
    end else begin
      angle_overlap = !(corner[0].right && corner[1].right && corner[2].right && corner[3].right) &&
                      !(corner[0].left && corner[1].left && corner[2].left && corner[3].left);
    end
    edge_on = crossing[1].edge_on || crossing[2].edge_on || crossing[3].edge_on;
    height_overlap = !(corner[0].above && corner[1].above && corner[2].above && corner[3].above &&
                       crossing[1].above && crossing[2].above && crossing[3].above) &&
                     !(corner[0].below && corner[1].below && corner[2].below && corner[3].below &&
                       crossing[1].below && crossing[2].below && crossing[3].below);
    // An eye outside the radius, or too close to it, leaves the box test alone to decide
    query_listed = !corner[0].eye_inside || edge_on || (angle_overlap && height_overlap);
  end

endmodule
