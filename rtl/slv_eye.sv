// =============================================================================
// slv_eye.sv : pixel pipeline of one eye
// =============================================================================

module slv_eye
  import slv_pkg::*;
#(
    parameter int unsigned EYE = 0,
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned LANES_PER_EYE = 4,
    parameter int unsigned CACHE_KIB = 32,
    parameter int unsigned MAX_WIDTH = 1920
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  slv_cfg_t                             cdc_eye_active,
    input  slv_level_table_t                     cdc_eye_levels,

    // Display timing
    input  logic                                 disp_line_start,
    input  logic [COORD_W-1:0]                   disp_line_index,

    // Frame control
    input  logic                                 frame_eye_running,
    input  logic                                 frame_eye_size_hold,
    input  logic                                 frame_eye_frame_start,
    input  logic                                 frame_eye_frame_parity,
    input  logic                                 frame_eye_abandon,
    output logic                                 eye_frame_slice_done,
    output logic                                 eye_frame_frame_done,

    // Slice setup
    input  logic                                 setup_table_write,
    input  logic                                 setup_table_bank,
    input  logic [LAYER_W-1:0]                   setup_table_layer,
    input  logic [TABLE_WORD_W-1:0]              setup_table_word,
    input  fp32_t                                setup_table_data,
    input  logic                                 setup_eye_ready,
    input  logic [SLICE_W-1:0]                   setup_eye_slice,
    input  logic                                 setup_eye_bank,

    // Grid fetch
    input  logic [SLICE_W:0]                     grid_eye_rows_loaded,
    output logic                                 raygen_grid_read,
    output logic [SLICE_W-1:0]                   raygen_grid_slice,
    output logic [GRID_POINT_W-1:0]              raygen_grid_point,
    input  slv_ray_t [1:0]                       grid_raygen_corner,
    output logic                                 binner_grid_read,
    output logic [SLICE_W-1:0]                   binner_grid_slice,
    output logic [GRID_POINT_W-1:0]              binner_grid_point,
    input  slv_ray_t [1:0]                       grid_binner_corner,
    output logic                                 eye_grid_slice_done,

    // Line reads
    output logic [LANES_PER_EYE-1:0]             fetch_axi_req_valid,
    input  logic [LANES_PER_EYE-1:0]             axi_fetch_req_ready,
    output slv_read_req_t [LANES_PER_EYE-1:0]    fetch_axi_req,
    input  logic [LANES_PER_EYE-1:0]             axi_fetch_beat_valid,
    input  slv_read_beat_t                       axi_fetch_beat,

    // AXI4-Stream
    output logic [TDATA_W-1:0]                   axis_tdata,
    output logic                                 axis_tvalid,
    input  logic                                 axis_tready,
    output logic                                 axis_tuser,
    output logic                                 axis_tlast,

    // Events
    output logic [3:0]                           eye_event_drops,
    output logic                                 eye_event_underflow
);

  localparam int unsigned TABLE_PORTS = LANES_PER_EYE + 1;
  localparam int unsigned BINNER_PORT = LANES_PER_EYE;

  // ---------------------------------------------------------------------------
  // Transform table
  // ---------------------------------------------------------------------------
  logic [TABLE_PORTS-1:0]                unit_table_read;
  logic [TABLE_PORTS-1:0]                unit_table_bank;
  logic [TABLE_PORTS-1:0][LAYER_W-1:0]   unit_table_layer;
  slv_table_entry_t [TABLE_PORTS-1:0]    table_unit_entry;

  slv_xform_table #(
      .MAX_LAYERS(MAX_LAYERS),
      .READ_PORTS(TABLE_PORTS)
  ) u_xform_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .setup_table_write(setup_table_write),
      .setup_table_bank (setup_table_bank),
      .setup_table_layer(setup_table_layer),
      .setup_table_word (setup_table_word),
      .setup_table_data (setup_table_data),
      .unit_table_read  (unit_table_read),
      .unit_table_bank  (unit_table_bank),
      .unit_table_layer (unit_table_layer),
      .table_unit_entry (table_unit_entry)
  );

  // ---------------------------------------------------------------------------
  // Cell binner
  // ---------------------------------------------------------------------------
  logic [1:0]                binner_raygen_bank_valid;
  logic [1:0][SLICE_W-1:0]   binner_raygen_bank_slice;
  logic [1:0][CELL_W:0]      binner_raygen_bank_listed;
  logic                      raygen_binner_release;
  logic                      raygen_binner_release_bank;
  logic                      raygen_binner_read;
  logic                      raygen_binner_bank;
  logic [CELL_W-1:0]         raygen_binner_cell;
  slv_cell_list_t            binner_raygen_cell_list;

  slv_binner #(
      .EYE          (EYE),
      .MAX_LAYERS   (MAX_LAYERS),
      .LANES_PER_EYE(LANES_PER_EYE)
  ) u_binner (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cdc_eye_active            (cdc_eye_active),
      .frame_eye_frame_start     (frame_eye_frame_start),
      .setup_binner_ready        (setup_eye_ready),
      .setup_binner_slice        (setup_eye_slice),
      .setup_binner_bank         (setup_eye_bank),
      .grid_binner_rows_loaded   (grid_eye_rows_loaded),
      .binner_grid_read          (binner_grid_read),
      .binner_grid_slice         (binner_grid_slice),
      .binner_grid_point         (binner_grid_point),
      .grid_binner_corner        (grid_binner_corner),
      .binner_table_read         (unit_table_read[BINNER_PORT]),
      .binner_table_bank         (unit_table_bank[BINNER_PORT]),
      .binner_table_layer        (unit_table_layer[BINNER_PORT]),
      .table_binner_entry        (table_unit_entry[BINNER_PORT]),
      .binner_raygen_bank_valid  (binner_raygen_bank_valid),
      .binner_raygen_bank_slice  (binner_raygen_bank_slice),
      .binner_raygen_bank_listed (binner_raygen_bank_listed),
      .raygen_binner_release     (raygen_binner_release),
      .raygen_binner_release_bank(raygen_binner_release_bank),
      .raygen_binner_read        (raygen_binner_read),
      .raygen_binner_bank        (raygen_binner_bank),
      .raygen_binner_cell        (raygen_binner_cell),
      .binner_raygen_cell_list   (binner_raygen_cell_list),
      .binner_event_drops        (eye_event_drops)
  );

  // ---------------------------------------------------------------------------
  // Ray generator
  // ---------------------------------------------------------------------------
  logic [2:0]                          fetch_raygen_credit;
  slv_slot_t                           out_raygen_slot;
  slv_slot_t                           out_raygen_skip_slot;
  logic                                raygen_lane_valid;
  slv_pixel_tag_t                      raygen_lane_tag;
  slv_ray_t                            raygen_lane_ray;
  slv_lane_job_t [LANES_PER_EYE-1:0]   raygen_lane_job;
  logic                                raygen_eye_slice_done;
  logic                                raygen_eye_frame_done;

  slv_raygen #(
      .LANES_PER_EYE(LANES_PER_EYE)
  ) u_raygen (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cdc_eye_global            (cdc_eye_active.general),
      .frame_eye_frame_start     (frame_eye_frame_start),
      .frame_eye_frame_parity    (frame_eye_frame_parity),
      .frame_eye_abandon         (frame_eye_abandon),
      .binner_raygen_bank_valid  (binner_raygen_bank_valid),
      .binner_raygen_bank_slice  (binner_raygen_bank_slice),
      .binner_raygen_bank_listed (binner_raygen_bank_listed),
      .raygen_binner_release     (raygen_binner_release),
      .raygen_binner_release_bank(raygen_binner_release_bank),
      .raygen_binner_read        (raygen_binner_read),
      .raygen_binner_bank        (raygen_binner_bank),
      .raygen_binner_cell        (raygen_binner_cell),
      .binner_raygen_cell_list   (binner_raygen_cell_list),
      .grid_raygen_rows_loaded   (grid_eye_rows_loaded),
      .raygen_grid_read          (raygen_grid_read),
      .raygen_grid_slice         (raygen_grid_slice),
      .raygen_grid_point         (raygen_grid_point),
      .grid_raygen_corner        (grid_raygen_corner),
      .fetch_raygen_credit       (fetch_raygen_credit),
      .out_raygen_slot           (out_raygen_slot),
      .out_raygen_skip_slot      (out_raygen_skip_slot),
      .raygen_lane_valid         (raygen_lane_valid),
      .raygen_lane_tag           (raygen_lane_tag),
      .raygen_lane_ray           (raygen_lane_ray),
      .raygen_lane_job           (raygen_lane_job),
      .raygen_eye_slice_done     (raygen_eye_slice_done),
      .raygen_eye_frame_done     (raygen_eye_frame_done)
  );

  assign eye_frame_slice_done = raygen_eye_slice_done;
  assign eye_frame_frame_done = raygen_eye_frame_done;
  assign eye_grid_slice_done  = raygen_eye_slice_done;

  // ---------------------------------------------------------------------------
  // Intersection lanes
  // ---------------------------------------------------------------------------
  logic [LANES_PER_EYE-1:0]            lane_fetch_valid;
  slv_pixel_tag_t [LANES_PER_EYE-1:0]  lane_fetch_tag;
  slv_sample_t [LANES_PER_EYE-1:0]     lane_fetch_sample;

  for (genvar lane = 0; lane < LANES_PER_EYE; lane++) begin : g_lane
    slv_lane #(
        .MAX_LAYERS(MAX_LAYERS)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .cdc_eye_active   (cdc_eye_active),
        .cdc_eye_levels   (cdc_eye_levels),
        .lane_table_read  (unit_table_read[lane]),
        .lane_table_bank  (unit_table_bank[lane]),
        .lane_table_layer (unit_table_layer[lane]),
        .table_lane_entry (table_unit_entry[lane]),
        .raygen_lane_valid(raygen_lane_valid),
        .raygen_lane_tag  (raygen_lane_tag),
        .raygen_lane_ray  (raygen_lane_ray),
        .raygen_lane_job  (raygen_lane_job[lane]),
        .lane_fetch_valid (lane_fetch_valid[lane]),
        .lane_fetch_tag   (lane_fetch_tag[lane]),
        .lane_fetch_sample(lane_fetch_sample[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Texel fetch
  // ---------------------------------------------------------------------------
  logic                                 fetch_out_head_valid;
  slv_pixel_tag_t                       fetch_out_head_tag;
  logic                                 out_fetch_ready;
  logic                                 fetch_filter_valid;
  slv_pixel_tag_t                       fetch_filter_tag;
  slv_footprint_t [LANES_PER_EYE-1:0]   fetch_filter_footprint;

  slv_texel_fetch #(
      .LANES_PER_EYE(LANES_PER_EYE),
      .CACHE_KIB    (CACHE_KIB)
  ) u_texel_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_fetch_invalidate(frame_eye_frame_start),
      .lane_fetch_valid      (lane_fetch_valid[0]),
      .lane_fetch_tag        (lane_fetch_tag[0]),
      .lane_fetch_sample     (lane_fetch_sample),
      .fetch_raygen_credit   (fetch_raygen_credit),
      .fetch_axi_req_valid   (fetch_axi_req_valid),
      .axi_fetch_req_ready   (axi_fetch_req_ready),
      .fetch_axi_req         (fetch_axi_req),
      .axi_fetch_beat_valid  (axi_fetch_beat_valid),
      .axi_fetch_beat        (axi_fetch_beat),
      .fetch_out_head_valid  (fetch_out_head_valid),
      .fetch_out_head_tag    (fetch_out_head_tag),
      .out_fetch_ready       (out_fetch_ready),
      .fetch_filter_valid    (fetch_filter_valid),
      .fetch_filter_tag      (fetch_filter_tag),
      .fetch_filter_footprint(fetch_filter_footprint)
  );

  // ---------------------------------------------------------------------------
  // Filters
  // ---------------------------------------------------------------------------
  logic [LANES_PER_EYE-1:0]            filter_blend_valid;
  slv_pixel_tag_t [LANES_PER_EYE-1:0]  filter_blend_tag;
  slv_color_t [LANES_PER_EYE-1:0]      filter_blend_color;

  for (genvar lane = 0; lane < LANES_PER_EYE; lane++) begin : g_filter
    slv_filter u_filter (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .fetch_filter_valid    (fetch_filter_valid),
        .fetch_filter_tag      (fetch_filter_tag),
        .fetch_filter_footprint(fetch_filter_footprint[lane]),
        .filter_blend_valid    (filter_blend_valid[lane]),
        .filter_blend_tag      (filter_blend_tag[lane]),
        .filter_blend_color    (filter_blend_color[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Blend and output
  // ---------------------------------------------------------------------------
  logic                  blend_out_valid;
  slv_pixel_tag_t        blend_out_tag;
  logic [PIXEL_W-1:0]    blend_out_pixel;

  slv_blend #(
      .LANES_PER_EYE(LANES_PER_EYE)
  ) u_blend (
      .clk               (clk),
      .rst_n             (rst_n),
      .cdc_eye_background(cdc_eye_active.general.background),
      .filter_blend_valid(filter_blend_valid[0]),
      .filter_blend_tag  (filter_blend_tag[0]),
      .filter_blend_color(filter_blend_color),
      .blend_out_valid   (blend_out_valid),
      .blend_out_tag     (blend_out_tag),
      .blend_out_pixel   (blend_out_pixel)
  );

  slv_stream_out #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_stream_out (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cdc_eye_global        (cdc_eye_active.general),
      .frame_eye_running     (frame_eye_running),
      .frame_eye_size_hold   (frame_eye_size_hold),
      .frame_eye_frame_parity(frame_eye_frame_parity),
      .disp_line_start       (disp_line_start),
      .disp_line_index       (disp_line_index),
      .blend_out_valid       (blend_out_valid),
      .blend_out_tag         (blend_out_tag),
      .blend_out_pixel       (blend_out_pixel),
      .fetch_out_head_valid  (fetch_out_head_valid),
      .fetch_out_head_tag    (fetch_out_head_tag),
      .out_fetch_ready       (out_fetch_ready),
      .raygen_out_valid      (raygen_lane_valid),
      .raygen_out_tag        (raygen_lane_tag),
      .out_raygen_slot       (out_raygen_slot),
      .out_raygen_skip_slot  (out_raygen_skip_slot),
      .axis_tdata            (axis_tdata),
      .axis_tvalid           (axis_tvalid),
      .axis_tready           (axis_tready),
      .axis_tuser            (axis_tuser),
      .axis_tlast            (axis_tlast),
      .out_event_underflow   (eye_event_underflow)
  );

endmodule
