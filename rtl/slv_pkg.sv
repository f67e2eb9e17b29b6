// =============================================================================
// slv_pkg.sv : shared types, formats and limits
// =============================================================================

package slv_pkg;

  // ---------------------------------------------------------------------------
  // Build limits
  // ---------------------------------------------------------------------------
  localparam int unsigned LAYER_LIMIT = 16;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned LANE_LIMIT = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned RANK_W = 2;
  localparam int unsigned PASS_LIMIT = 2;
  localparam int unsigned EYES = 2;

  localparam int unsigned COORD_W = 12;
  localparam int unsigned SLICE_ROWS = 32;
  localparam int unsigned CELL_SIZE = 32;
  localparam int unsigned SLICE_W = 6;
  localparam int unsigned CELL_W = 6;
  localparam int unsigned GRID_POINT_W = 7;

  localparam int unsigned TEX_DIM_W = 13;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned LEVEL_LIMIT = 13;
  localparam int unsigned LEVEL_OFFSET_W = 20;
  localparam int unsigned TILE_ROW_W = 10;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned LOD_BIAS_W = 8;

  // ---------------------------------------------------------------------------
  // Memory and bus
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned LINE_OFFSET_W = 7;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEATS_PER_LINE = 4;
  localparam int unsigned READ_LIMIT = 128;
  localparam int unsigned TEXELS_PER_BEAT = 8;

  // Read requesters: lanes of the left eye, lanes of the right eye, grid fetch
  localparam int unsigned REQUESTERS = 2 * LANE_LIMIT + 1;
  localparam int unsigned REQUESTER_W = 4;
  localparam int unsigned GRID_REQUESTER = 2 * LANE_LIMIT;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Colour
  // ---------------------------------------------------------------------------
  localparam int unsigned CHANNEL_W = 10;
  localparam int unsigned PIXEL_W = 3 * CHANNEL_W;
  localparam int unsigned TDATA_W = 32;
  localparam int unsigned LINEAR_W = 16;
  localparam int unsigned TEXEL_W = 32;

  // ---------------------------------------------------------------------------
  // Flow control depths shared by producer and consumer
  // ---------------------------------------------------------------------------
  // The ray generator's credits cover the lanes' latency, so the skid buffer
  // must exceed LANE_LATENCY plus the issue pipeline to keep one pixel per clock.
  localparam int unsigned SKID_PIXELS = 256;
  localparam int unsigned LATENCY_PIXELS = 512;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 13;
  localparam int unsigned APB_DATA_W = 32;

  // Global registers (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 13'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 13'h004;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 13'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 13'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 13'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 13'h014;
  localparam logic [APB_ADDR_W-1:0] REG_DISPLAY_SIZE = 13'h020;
  localparam logic [APB_ADDR_W-1:0] REG_V_TOTAL = 13'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LEAD_LINES = 13'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LEAD_CYCLES = 13'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_POSE_WINDOW = 13'h030;
  localparam logic [APB_ADDR_W-1:0] REG_BACKGROUND = 13'h034;
  localparam logic [APB_ADDR_W-1:0] REG_GRID_BASE_LEFT_LO = 13'h040;
  localparam logic [APB_ADDR_W-1:0] REG_GRID_BASE_LEFT_HI = 13'h044;
  localparam logic [APB_ADDR_W-1:0] REG_GRID_BASE_RIGHT_LO = 13'h048;
  localparam logic [APB_ADDR_W-1:0] REG_GRID_BASE_RIGHT_HI = 13'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_EYE_POSITION_LEFT = 13'h070;
  localparam logic [APB_ADDR_W-1:0] REG_EYE_POSITION_RIGHT = 13'h090;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 13'h100;
  localparam logic [APB_ADDR_W-1:0] REG_LAYER_BASE = 13'h1000;
  localparam int unsigned LAYER_STRIDE = 64;

  // Word offsets inside one layer entry
  localparam int unsigned LAYER_CTRL = 0;
  localparam int unsigned LAYER_QUAT = 1;
  localparam int unsigned LAYER_POS = 5;
  localparam int unsigned LAYER_GEOM = 8;
  localparam int unsigned LAYER_TEX_BASE_LO = 11;
  localparam int unsigned LAYER_TEX_BASE_HI = 12;
  localparam int unsigned LAYER_TEX_SIZE = 13;

  localparam logic [31:0] BLOCK_ID = 32'h534C_5601;

  // ---------------------------------------------------------------------------
  // Counters, in register order from REG_COUNTER_BASE
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    COUNT_FRAMES          = 4'd0,
    COUNT_LATE_POSES      = 4'd1,
    COUNT_LATE_SLICES     = 4'd2,
    COUNT_DROPS_LEFT      = 4'd3,
    COUNT_DROPS_RIGHT     = 4'd4,
    COUNT_UNDERFLOW_LEFT  = 4'd5,
    COUNT_UNDERFLOW_RIGHT = 4'd6,
    COUNT_AXI_ERRORS      = 4'd7,
    COUNT_TIMING_ERRORS   = 4'd8,
    COUNT_PROTOCOL_ERRORS = 4'd9
  } slv_counter_e;
  localparam int unsigned COUNTERS = 10;
  localparam int unsigned COUNTER_W = 32;

  // Interrupt status bits
  typedef enum int unsigned {
    IRQ_FRAME           = 0,
    IRQ_LATE_POSE       = 1,
    IRQ_LATE_SLICE      = 2,
    IRQ_DROP_LEFT       = 3,
    IRQ_DROP_RIGHT      = 4,
    IRQ_UNDERFLOW_LEFT  = 5,
    IRQ_UNDERFLOW_RIGHT = 6,
    IRQ_AXI_ERROR       = 7,
    IRQ_TIMING_ERROR    = 8,
    IRQ_PROTOCOL_ERROR  = 9,
    IRQ_TAKE_DISCARDED  = 10
  } slv_irq_e;
  localparam int unsigned IRQ_BITS = 11;

  // ---------------------------------------------------------------------------
  // Numbers
  // ---------------------------------------------------------------------------
  typedef logic [31:0] fp32_t;

  localparam fp32_t FP32_ZERO = 32'h0000_0000;
  localparam fp32_t FP32_ONE = 32'h3F80_0000;
  localparam fp32_t FP32_HALF = 32'h3F00_0000;
  localparam fp32_t FP32_TWO = 32'h4000_0000;
  localparam fp32_t FP32_MINUS_ONE = 32'hBF80_0000;

  typedef struct packed {
    fp32_t x;
    fp32_t y;
    fp32_t z;
  } slv_vec3_t;

  typedef struct packed {
    fp32_t x;
    fp32_t y;
    fp32_t z;
    fp32_t w;
  } slv_quat_t;

  typedef struct packed {
    slv_quat_t orientation;
    slv_vec3_t position;
  } slv_pose_t;

  // 3 x 4 matrix, element [row][column], column 3 is the translation
  typedef fp32_t [2:0][3:0] slv_mat34_t;

  localparam int unsigned XFORM_WORDS = 12;
  localparam int unsigned TABLE_WORDS = 2 * XFORM_WORDS;
  localparam int unsigned TABLE_WORD_W = 5;

  // Cycles from an entry's last word to its binner record in the table, which
  // forms the layer origin on its own multiply-add (3 FP_FMA_LATENCY + 4)
  localparam int unsigned TABLE_ORIGIN_LATENCY = 25;

  // One transform table entry: the lane matrix and the binner's record
  typedef struct packed {
    slv_mat34_t bound;
    slv_mat34_t xform;
  } slv_table_entry_t;

  // Latencies of the FP32 units, in cycles from operands to result
  localparam int unsigned FP_ADD_LATENCY = 4;
  localparam int unsigned FP_MUL_LATENCY = 3;
  localparam int unsigned FP_FMA_LATENCY = 7;
  localparam int unsigned FP_RECIP_LATENCY = 8;
  localparam int unsigned FP_SQRT_LATENCY = 14;
  localparam int unsigned FP_ATAN2_LATENCY = 28;
  localparam int unsigned FP_TO_FIXED_LATENCY = 3;
  localparam int unsigned FP_LOG2_LATENCY = 1;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FMT_RGBA8      = 2'd0,
    FMT_RGBA8_SRGB = 2'd1,
    FMT_RGB10A2    = 2'd2,
    FMT_RESERVED   = 2'd3
  } slv_format_e;

  typedef struct packed {
    logic                         enable;
    logic                         cylinder;
    logic                         head_locked;
    logic [EYES-1:0]              eye_mask;
    logic                         straight_alpha;
    logic                         use_alpha;
    slv_format_e                  format;
    logic [LEVEL_W-1:0]           levels;
    logic signed [LOD_BIAS_W-1:0] lod_bias;
    slv_pose_t                    pose;
    fp32_t                        size_a;
    fp32_t                        size_b;
    fp32_t                        size_c;
    logic [LINE_ADDR_W-1:0]       tex_base;
    logic [TEX_DIM_W-1:0]         tex_width;
    logic [TEX_DIM_W-1:0]         tex_height;
  } slv_layer_cfg_t;

  typedef struct packed {
    logic [COORD_W-1:0]               width;
    logic [COORD_W-1:0]               height;
    logic [COORD_W-1:0]               v_total;
    logic [7:0]                       lead_lines;
    logic [15:0]                      lead_cycles;
    logic [15:0]                      pose_window;
    logic [PIXEL_W-1:0]               background;
    logic [EYES-1:0][LINE_ADDR_W-1:0] grid_base;
    slv_vec3_t [EYES-1:0]             eye_position;
  } slv_global_cfg_t;

  // Reset values of the shadowed global registers
  localparam slv_global_cfg_t GLOBAL_CFG_RESET = '{
      width: COORD_W'(256),
      height: COORD_W'(256),
      v_total: COORD_W'(300),
      lead_lines: 8'd2,
      lead_cycles: 16'd0,
      pose_window: 16'd400,
      background: '0,
      grid_base: '0,
      eye_position: '0
  };

  typedef struct packed {
    slv_global_cfg_t general;
    slv_layer_cfg_t [LAYER_LIMIT-1:0] layer;
  } slv_cfg_t;

  // Derived at the take point: line offset of each level from the texture base
  typedef logic [LAYER_LIMIT-1:0][LEVEL_LIMIT-1:0][LEVEL_OFFSET_W-1:0] slv_level_table_t;

  // ---------------------------------------------------------------------------
  // Events into the counters and interrupt status
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 frame;
    logic                 late_pose;
    logic                 late_slice;
    logic [EYES-1:0][3:0] drops;
    logic [EYES-1:0]      underflow;
    logic                 axi_error;
    logic                 timing_error;
    logic                 protocol_error;
  } slv_events_t;

  // ---------------------------------------------------------------------------
  // Pixel path
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    QUAD_TOP_LEFT     = 2'd0,
    QUAD_TOP_RIGHT    = 2'd1,
    QUAD_BOTTOM_LEFT  = 2'd2,
    QUAD_BOTTOM_RIGHT = 2'd3
  } slv_quad_pos_e;

  // Travels with every pixel from the ray generator to the pixel buffer
  typedef struct packed {
    logic               frame;
    logic [COORD_W-1:0] row;
    logic [COORD_W-1:0] col;
    slv_quad_pos_e      quad_pos;
    logic               first_pass;
    logic               last_pass;
    logic               bank;
  } slv_pixel_tag_t;

  typedef struct packed {
    fp32_t x;
    fp32_t y;
  } slv_ray_t;

  typedef struct packed {
    logic               valid;
    logic [LAYER_W-1:0] layer;
    logic [RANK_W-1:0]  rank;
  } slv_lane_job_t;

  typedef struct packed {
    logic two_pass;
    slv_lane_job_t [PASS_LIMIT-1:0][LANE_LIMIT-1:0] job;
  } slv_cell_list_t;

  typedef struct packed {
    slv_format_e format;
    logic        straight_alpha;
    logic        ignore_alpha;
  } slv_texture_attr_t;

  // Lane to texel fetch
  typedef struct packed {
    logic                   hit;
    slv_texture_attr_t      attr;
    logic [RANK_W-1:0]      rank;
    logic [LEVEL_W-1:0]     level;
    logic [LINE_ADDR_W-1:0] line;
    logic [TILE_ROW_W-1:0]  tiles_per_row;
    logic [COORD_W-1:0]     x;
    logic [COORD_W-1:0]     y;
    logic [FRAC_W-1:0]      frac_x;
    logic [FRAC_W-1:0]      frac_y;
  } slv_sample_t;

  // Texel fetch to filter, texels in the order (x, y), (x+1, y), (x, y+1), (x+1, y+1)
  typedef struct packed {
    logic                    hit;
    slv_texture_attr_t       attr;
    logic [RANK_W-1:0]       rank;
    logic [FRAC_W-1:0]       frac_x;
    logic [FRAC_W-1:0]       frac_y;
    logic [3:0][TEXEL_W-1:0] texel;
  } slv_footprint_t;

  // Filter to blend, premultiplied linear light
  typedef struct packed {
    logic                hit;
    logic [RANK_W-1:0]   rank;
    logic [LINEAR_W-1:0] red;
    logic [LINEAR_W-1:0] green;
    logic [LINEAR_W-1:0] blue;
    logic [LINEAR_W-1:0] alpha;
  } slv_color_t;

  // Next display slot of a stream
  typedef struct packed {
    logic               frame;
    logic [COORD_W-1:0] row;
    logic [COORD_W-1:0] col;
  } slv_slot_t;

  // Read requests on 128-byte lines
  typedef struct packed {logic [LINE_ADDR_W-1:0] line;} slv_read_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  error;
  } slv_read_beat_t;

  // ---------------------------------------------------------------------------
  // Filter, blend and stream output
  // ---------------------------------------------------------------------------
  localparam int unsigned FILTER_LATENCY = 7;
  localparam int unsigned FILTER_FRAC_W = 18;
  localparam int unsigned FILTER_LINEAR_W = FILTER_FRAC_W + 1;
  localparam int unsigned BLEND_LATENCY = 12;
  localparam int unsigned PIXEL_BUFFER_ROWS = 3;
  localparam int unsigned ROW_SLOT_W = 2;

  // ---------------------------------------------------------------------------
  // Texel fetch
  // ---------------------------------------------------------------------------
  // Sizes cover the largest slice (256 lines). Sequence numbers need half their
  // range above the fills of every pixel that the unit can hold, about 2,600.
  localparam int unsigned FETCH_SLOT_W = 8;
  localparam int unsigned FETCH_SEQ_W = 13;
  localparam int unsigned FETCH_COUNT_W = 10;
  localparam int unsigned FETCH_ENTRY_LIMIT = 16;
  localparam int unsigned FETCH_ENTRY_W = 4;
  localparam int unsigned FETCH_QUADS = 4;

  // Fields of one lane's sample that travel to the filter
  typedef struct packed {
    logic              hit;
    slv_texture_attr_t attr;
    logic [RANK_W-1:0] rank;
    logic [FRAC_W-1:0] frac_x;
    logic [FRAC_W-1:0] frac_y;
    logic [2:0]        column;
    logic [1:0]        row;
  } slv_fetch_payload_t;

  // One lane's sample in the latency FIFO, slots in footprint texel order
  typedef struct packed {
    slv_fetch_payload_t           payload;
    logic                         wait_fill;
    logic [FETCH_SEQ_W-1:0]       release_needed;
    logic [3:0][FETCH_SLOT_W-1:0] slot;
  } slv_fetch_sample_t;

  // Distinct lines of one quad and lane, with the pixels that use each
  typedef struct packed {
    logic [FETCH_ENTRY_LIMIT-1:0][LINE_ADDR_W-1:0] line;
    logic [FETCH_ENTRY_LIMIT-1:0][3:0]             pixels;
    logic [FETCH_ENTRY_W:0]                        entries;
  } slv_fetch_lookups_t;

  // Per-pixel part of one quad and lane
  typedef struct packed {
    slv_fetch_payload_t [3:0]           payload;
    logic [3:0][3:0][FETCH_ENTRY_W-1:0] texel_entry;
  } slv_fetch_quad_lane_t;

  // ---------------------------------------------------------------------------
  // Slice setup
  // ---------------------------------------------------------------------------
  localparam int unsigned SETUP_REG_W = 9;
  localparam int unsigned SETUP_PC_W = 12;
  localparam int unsigned SETUP_OPERAND_STAGES = 2;
  localparam int unsigned SETUP_SEED_INDEX_W = 6;
  localparam int unsigned SETUP_SEED_FRACTION_W = 10;

  // Configuration operands of a_index when a_cfg is set
  localparam int unsigned SETUP_CFG_QX = 0;
  localparam int unsigned SETUP_CFG_QY = 1;
  localparam int unsigned SETUP_CFG_QZ = 2;
  localparam int unsigned SETUP_CFG_QW = 3;
  localparam int unsigned SETUP_CFG_PX = 4;
  localparam int unsigned SETUP_CFG_PY = 5;
  localparam int unsigned SETUP_CFG_PZ = 6;
  localparam int unsigned SETUP_CFG_SIZE_A = 7;
  localparam int unsigned SETUP_CFG_SIZE_B = 8;
  localparam int unsigned SETUP_CFG_ASPECT_OR_ONE = 9;
  localparam int unsigned SETUP_CFG_W0_OR_ONE = 10;
  localparam int unsigned SETUP_CFG_W0_IF_QUAD = 11;
  localparam int unsigned SETUP_CFG_H0 = 12;
  localparam int unsigned SETUP_CFG_SEED_A = 13;
  localparam int unsigned SETUP_CFG_SEED_B = 14;
  localparam int unsigned SETUP_CFG_EYE_PX = 20;
  localparam int unsigned SETUP_CFG_EYE_PY = 21;
  localparam int unsigned SETUP_CFG_EYE_PZ = 22;
  localparam int unsigned SETUP_CFG_HEAD_QX = 24;
  localparam int unsigned SETUP_CFG_HEAD_QY = 25;
  localparam int unsigned SETUP_CFG_HEAD_QZ = 26;
  localparam int unsigned SETUP_CFG_HEAD_QW = 27;

  // Constant operands of b_index and c_index
  localparam int unsigned SETUP_CONST_ZERO = 0;
  localparam int unsigned SETUP_CONST_ONE = 1;
  localparam int unsigned SETUP_CONST_TWO = 2;
  localparam int unsigned SETUP_CONST_HALF = 3;
  localparam int unsigned SETUP_CONST_CYLINDER = 4;
  localparam int unsigned SETUP_CONST_QUAD = 5;

  // Head-locked layers read the identity and the eyes' head positions kept at
  // this offset in place of the head rotation and the eyes' world positions
  localparam int unsigned SETUP_ALT_BIT = 4;

  typedef enum logic [1:0] {
    SETUP_C_REG   = 2'd0,
    SETUP_C_CONST = 2'd1,
    SETUP_C_POSE  = 2'd2
  } slv_setup_c_kind_e;

  // One instruction: y = (+/-a) * b + (+/-c), written to a register, the table or both
  typedef struct packed {
    logic                    valid;
    logic                    last;
    logic [LAYER_W-1:0]      layer;
    logic                    eye;
    logic                    a_cfg;
    logic                    a_neg;
    logic [SETUP_REG_W-1:0]  a_index;
    logic                    b_const;
    logic                    b_alt;
    logic [SETUP_REG_W-1:0]  b_index;
    slv_setup_c_kind_e       c_kind;
    logic                    c_neg;
    logic [SETUP_REG_W-1:0]  c_index;
    logic                    reg_write;
    logic [SETUP_REG_W-1:0]  reg_index;
    logic                    table_write;
    logic                    table_both;
    logic [TABLE_WORD_W-1:0] table_word;
    logic                    eye_done;
  } slv_setup_instr_t;
  localparam int unsigned SETUP_INSTR_W = $bits(slv_setup_instr_t);

  // ---------------------------------------------------------------------------
  // Intersection lane
  // ---------------------------------------------------------------------------
  // Ray to selected point, then derivatives, level and address
  localparam int unsigned LANE_POINT_LATENCY = 1 + 4 * FP_FMA_LATENCY + FP_MUL_LATENCY +
      FP_SQRT_LATENCY + FP_ADD_LATENCY + FP_RECIP_LATENCY + FP_MUL_LATENCY + 1 +
      FP_FMA_LATENCY + FP_ATAN2_LATENCY + FP_FMA_LATENCY + 1;
  localparam int unsigned LANE_LEVEL_LATENCY = 2 * FP_ADD_LATENCY + FP_MUL_LATENCY +
      FP_FMA_LATENCY + FP_LOG2_LATENCY + 12;
  localparam int unsigned LANE_LATENCY = LANE_POINT_LATENCY + LANE_LEVEL_LATENCY;

  // Point of a pixel on its layer, in level 0 texels
  typedef struct packed {
    logic  exists;
    logic  covered;
    logic  surface;
    fp32_t u;
    fp32_t v;
  } slv_lane_point_t;

endpackage
