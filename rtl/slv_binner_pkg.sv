// =============================================================================
// slv_binner_pkg.sv : binner fixed-point formats and layer records
// =============================================================================

package slv_binner_pkg;

  import slv_pkg::*;

  // ---------------------------------------------------------------------------
  // Fixed-point formats of the per-cell test
  // ---------------------------------------------------------------------------
  // Tangents saturate at +-128, far outside any display, so a clamped vertex
  // still lies beyond every cell.
  localparam int unsigned POINT_FRAC_W = 18;
  localparam int unsigned TANGENT_INT_W = 8;
  localparam int unsigned TANGENT_W = TANGENT_INT_W + POINT_FRAC_W;

  // Edge normals are scaled by a power of two so that max(|a|, |b|) is in [1, 2)
  localparam int unsigned COEF_INT_W = 2;
  localparam int unsigned COEF_W = COEF_INT_W + POINT_FRAC_W;

  // Offsets beyond +-4096 only keep their sign, which is all the test needs
  localparam int unsigned OFFSET_INT_W = 13;
  localparam int unsigned OFFSET_W = OFFSET_INT_W + POINT_FRAC_W;

  localparam int unsigned PRODUCT_W = COEF_W + TANGENT_W;
  localparam int unsigned EDGE_SUM_W = OFFSET_W + POINT_FRAC_W + 2;

  // Margin m = 2^-10 of the listing rule
  localparam logic signed [TANGENT_W-1:0] MARGIN = TANGENT_W'(1) << (POINT_FRAC_W - 10);

  // Near plane z = -2^-10 as FP32
  localparam fp32_t NEAR_DISTANCE = 32'h3A80_0000;
  localparam int unsigned NEAR_EXP_SHIFT = 10;

  localparam int unsigned QUAD_EDGES = 4;
  localparam int unsigned EDGES = QUAD_EDGES + 1;

  // ---------------------------------------------------------------------------
  // Corner phases of a layer record
  // ---------------------------------------------------------------------------
  // A quad takes one phase per edge of its rectangle, a cylinder's box one
  // phase per vertical edge
  localparam int unsigned PHASES = 4;
  localparam int unsigned PHASE_W = $clog2(PHASES);

  // ---------------------------------------------------------------------------
  // Latencies
  // ---------------------------------------------------------------------------
  localparam int unsigned PREP_CORNER_LATENCY = 3 * FP_FMA_LATENCY;
  localparam int unsigned PREP_EDGE_LATENCY = FP_MUL_LATENCY + FP_FMA_LATENCY;
  localparam int unsigned PREP_PROJECT_LATENCY = FP_RECIP_LATENCY + FP_MUL_LATENCY;
  localparam int unsigned PREP_CLIP_LATENCY = FP_ADD_LATENCY + FP_RECIP_LATENCY + FP_MUL_LATENCY +
      FP_FMA_LATENCY;
  localparam int unsigned PREP_DOT_LATENCY = FP_MUL_LATENCY + 2 * FP_FMA_LATENCY;
  localparam int unsigned PREP_NEAR_LATENCY = PREP_DOT_LATENCY + FP_ADD_LATENCY;
  localparam int unsigned PREP_BRANCH_LATENCY =
      (PREP_CLIP_LATENCY > PREP_EDGE_LATENCY && PREP_CLIP_LATENCY > PREP_PROJECT_LATENCY) ?
      PREP_CLIP_LATENCY : (PREP_EDGE_LATENCY > PREP_PROJECT_LATENCY) ? PREP_EDGE_LATENCY :
      PREP_PROJECT_LATENCY;
  localparam int unsigned PREP_ALIGN_LATENCY =
      (PREP_CORNER_LATENCY + PREP_BRANCH_LATENCY > PREP_NEAR_LATENCY) ?
      PREP_CORNER_LATENCY + PREP_BRANCH_LATENCY : PREP_NEAR_LATENCY;

  // Alignment, scaling, fixed point, phase box, record
  localparam int unsigned PREP_LATENCY = PREP_ALIGN_LATENCY + 1 + FP_TO_FIXED_LATENCY + 2;

  // Selection, operands, arithmetic, write
  localparam int unsigned EXTENT_LATENCY =
      (FP_RECIP_LATENCY + FP_ADD_LATENCY > FP_FMA_LATENCY + 1) ?
      FP_RECIP_LATENCY + FP_MUL_LATENCY + FP_ADD_LATENCY + 3 :
      FP_FMA_LATENCY + 1 + FP_MUL_LATENCY + 3;

  // ---------------------------------------------------------------------------
  // Layer extents
  // ---------------------------------------------------------------------------
  // Half extents along x and y in the layer's own space, in metres, and the
  // far face of a cylinder's box; a quad has zero depth
  typedef struct packed {
    fp32_t half_x;
    fp32_t half_y;
    fp32_t far_z;
  } extent_t;

  typedef logic signed [TANGENT_W-1:0] tangent_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;

  // Half-plane a tx + b ty - c <= 0 holds the layer's projection
  typedef struct packed {
    coef_t   a;
    coef_t   b;
    offset_t c;
  } edge_t;

  typedef struct packed {
    tangent_t x_min;
    tangent_t x_max;
    tangent_t y_min;
    tangent_t y_max;
  } box_t;

  // Everything the per-cell test needs about one layer
  // A cylinder's record is its box's bound, and the range test also decides
  typedef struct packed {
    logic               cylinder;
    logic               never_listed;
    logic               opaque;
    logic [LAYER_W-1:0] layer;
    box_t               bound;
    edge_t [EDGES-1:0]  edge_line;
  } layer_record_t;

  // Half angle and half height of a cylinder's arc, each grown by the margin
  typedef struct packed {
    fp32_t angle;
    fp32_t height;
  } limit_t;

  // Where one corner ray meets a cylinder seen from inside, against the arc
  // grown by the margin
  typedef struct packed {
    logic eye_inside;
    logic right;
    logic left;
    logic back_right;
    logic back_left;
    logic above;
    logic below;
  } arc_flags_t;

  // Lane jobs of a cell before they are written
  localparam int unsigned KEEP_LIMIT = 4;

endpackage
