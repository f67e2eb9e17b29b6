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
  typedef struct packed {
    logic               always_listed;
    logic               never_listed;
    logic               opaque;
    logic [LAYER_W-1:0] layer;
    box_t               bound;
    edge_t [EDGES-1:0]  edge_line;
  } layer_record_t;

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
