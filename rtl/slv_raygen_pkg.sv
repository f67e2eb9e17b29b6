// =============================================================================
// slv_raygen_pkg.sv : ray generator records and depths
// =============================================================================

package slv_raygen_pkg;

  import slv_pkg::*;

  localparam int unsigned PAIRS_PER_SLICE = SLICE_ROWS / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS_PER_SLICE);
  localparam int unsigned QUADS_PER_CELL = CELL_SIZE / 2;
  localparam int unsigned QUAD_W = $clog2(QUADS_PER_CELL);
  localparam int unsigned LOCAL_W = $clog2(CELL_SIZE);
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(SKID_PIXELS + 1);

  // Weights, two FP32 products, a fused multiply-add and the final sum
  localparam int unsigned INTERP_LATENCY = 2 + FP_MUL_LATENCY + FP_FMA_LATENCY + FP_ADD_LATENCY;

  // Cycles from the last pixel at the lanes to the slice done pulse, for the
  // lanes' transform table read of that pixel
  localparam int unsigned SLICE_DONE_DELAY = 8;

  // One cell of one row pair, or the end of a slice with no cell
  typedef struct packed {
    logic               epoch;
    logic               parity;
    logic               has_cell;
    logic               slice_end;
    logic               frame_end;
    logic [SLICE_W-1:0] slice;
    logic [PAIR_W-1:0]  pair;
    logic [CELL_W-1:0]  column;
    slv_ray_t [3:0]     corner;
    slv_cell_list_t     list;
  } raygen_record_t;

endpackage
