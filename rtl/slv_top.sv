// =============================================================================
// slv_top.sv : Silvester-LCE dual-eye layer compositor
// =============================================================================

module slv_top
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned LANES_PER_EYE = 4,
    parameter int unsigned CACHE_KIB = 32,
    parameter int unsigned MAX_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // APB4 slave (pclk)
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    // Head pose
    input  logic      pose_valid,
    output logic      pose_ready,
    input  slv_pose_t pose_data,

    // Display timing
    input logic               disp_line_start,
    input logic [COORD_W-1:0] disp_line_index,

    // AXI4 read master
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [    ADDR_W-1:0] axi_araddr,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic [           3:0] axi_arqos,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,

    // AXI4-Stream, left eye
    output logic [TDATA_W-1:0] left_tdata,
    output logic               left_tvalid,
    input  logic               left_tready,
    output logic               left_tuser,
    output logic               left_tlast,

    // AXI4-Stream, right eye
    output logic [TDATA_W-1:0] right_tdata,
    output logic               right_tvalid,
    input  logic               right_tready,
    output logic               right_tuser,
    output logic               right_tlast
);

  // ---------------------------------------------------------------------------
  // Registers and layer table
  // ---------------------------------------------------------------------------
  slv_cfg_t                 regs_cdc_committed;
  logic                     regs_cdc_enable;
  logic                     cdc_regs_take_busy;
  logic                     regs_cdc_count_req;
  logic     [          3:0] regs_cdc_count_index;
  logic                     cdc_regs_count_ack;
  logic     [COUNTER_W-1:0] cdc_regs_count_value;
  logic                     cdc_regs_core_ready;
  logic                     cdc_regs_running;
  logic     [ IRQ_BITS-1:0] cdc_regs_event;

  slv_regs #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_regs (
      .pclk                (pclk),
      .presetn             (presetn),
      .apb_paddr           (apb_paddr),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .regs_cdc_committed  (regs_cdc_committed),
      .regs_cdc_enable     (regs_cdc_enable),
      .cdc_regs_take_busy  (cdc_regs_take_busy),
      .regs_cdc_count_req  (regs_cdc_count_req),
      .regs_cdc_count_index(regs_cdc_count_index),
      .cdc_regs_count_ack  (cdc_regs_count_ack),
      .cdc_regs_count_value(cdc_regs_count_value),
      .cdc_regs_core_ready (cdc_regs_core_ready),
      .cdc_regs_running    (cdc_regs_running),
      .cdc_regs_event      (cdc_regs_event)
  );

  // ---------------------------------------------------------------------------
  // Configuration crossing
  // ---------------------------------------------------------------------------
  logic             cdc_frame_enable;
  logic             frame_cdc_take_req;
  logic             cdc_frame_take_done;
  logic             cdc_frame_take_valid;
  logic             frame_cdc_running;
  slv_cfg_t         cdc_core_active;
  slv_level_table_t cdc_core_levels;
  slv_events_t      core_cdc_events;

  slv_cfg_cdc #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_cfg_cdc (
      .pclk                (pclk),
      .presetn             (presetn),
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_cdc_committed  (regs_cdc_committed),
      .regs_cdc_enable     (regs_cdc_enable),
      .cdc_regs_take_busy  (cdc_regs_take_busy),
      .regs_cdc_count_req  (regs_cdc_count_req),
      .regs_cdc_count_index(regs_cdc_count_index),
      .cdc_regs_count_ack  (cdc_regs_count_ack),
      .cdc_regs_count_value(cdc_regs_count_value),
      .cdc_regs_core_ready (cdc_regs_core_ready),
      .cdc_regs_running    (cdc_regs_running),
      .cdc_regs_event      (cdc_regs_event),
      .cdc_frame_enable    (cdc_frame_enable),
      .frame_cdc_take_req  (frame_cdc_take_req),
      .cdc_frame_take_done (cdc_frame_take_done),
      .cdc_frame_take_valid(cdc_frame_take_valid),
      .frame_cdc_running   (frame_cdc_running),
      .cdc_core_active     (cdc_core_active),
      .cdc_core_levels     (cdc_core_levels),
      .core_cdc_events     (core_cdc_events)
  );

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  logic                    frame_setup_frame_start;
  logic                    setup_frame_frame_done;
  logic                    frame_setup_slice_start;
  logic      [SLICE_W-1:0] frame_setup_slice_index;
  logic                    frame_setup_slice_bank;
  slv_pose_t               frame_setup_slice_pose;
  logic                    setup_frame_slice_done;
  logic                    frame_grid_frame_start;
  logic                    frame_eye_running;
  logic                    frame_eye_size_hold;
  logic                    frame_eye_frame_start;
  logic                    frame_eye_frame_parity;
  logic                    frame_eye_abandon;
  logic      [   EYES-1:0] eye_frame_slice_done;
  logic      [   EYES-1:0] eye_frame_frame_done;
  logic                    frame_event_frame;
  logic                    frame_event_late_pose;
  logic                    frame_event_late_slice;
  logic                    frame_event_timing_error;

  slv_frame_ctrl u_frame_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cdc_frame_enable        (cdc_frame_enable),
      .frame_cdc_take_req      (frame_cdc_take_req),
      .cdc_frame_take_done     (cdc_frame_take_done),
      .cdc_frame_take_valid    (cdc_frame_take_valid),
      .frame_cdc_running       (frame_cdc_running),
      .cdc_frame_global        (cdc_core_active.general),
      .disp_line_start         (disp_line_start),
      .disp_line_index         (disp_line_index),
      .pose_valid              (pose_valid),
      .pose_ready              (pose_ready),
      .pose_data               (pose_data),
      .frame_setup_frame_start (frame_setup_frame_start),
      .setup_frame_frame_done  (setup_frame_frame_done),
      .frame_setup_slice_start (frame_setup_slice_start),
      .frame_setup_slice_index (frame_setup_slice_index),
      .frame_setup_slice_bank  (frame_setup_slice_bank),
      .frame_setup_slice_pose  (frame_setup_slice_pose),
      .setup_frame_slice_done  (setup_frame_slice_done),
      .frame_grid_frame_start  (frame_grid_frame_start),
      .frame_eye_running       (frame_eye_running),
      .frame_eye_size_hold     (frame_eye_size_hold),
      .frame_eye_frame_start   (frame_eye_frame_start),
      .frame_eye_frame_parity  (frame_eye_frame_parity),
      .frame_eye_abandon       (frame_eye_abandon),
      .eye_frame_slice_done    (eye_frame_slice_done),
      .eye_frame_frame_done    (eye_frame_frame_done),
      .frame_event_frame       (frame_event_frame),
      .frame_event_late_pose   (frame_event_late_pose),
      .frame_event_late_slice  (frame_event_late_slice),
      .frame_event_timing_error(frame_event_timing_error)
  );

  // ---------------------------------------------------------------------------
  // Slice setup
  // ---------------------------------------------------------------------------
  logic                     setup_table_write;
  logic                     setup_table_eye;
  logic                     setup_table_both;
  logic  [        EYES-1:0] setup_table_eye_write;
  logic                     setup_table_bank;
  logic  [     LAYER_W-1:0] setup_table_layer;
  logic  [TABLE_WORD_W-1:0] setup_table_word;
  fp32_t                    setup_table_data;
  logic  [        EYES-1:0] setup_eye_ready;
  logic  [     SLICE_W-1:0] setup_eye_slice;
  logic                     setup_eye_bank;

  slv_setup #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_setup (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cdc_setup_active       (cdc_core_active),
      .frame_setup_frame_start(frame_setup_frame_start),
      .setup_frame_frame_done (setup_frame_frame_done),
      .frame_setup_slice_start(frame_setup_slice_start),
      .frame_setup_slice_index(frame_setup_slice_index),
      .frame_setup_slice_bank (frame_setup_slice_bank),
      .frame_setup_slice_pose (frame_setup_slice_pose),
      .setup_frame_slice_done (setup_frame_slice_done),
      .setup_table_write      (setup_table_write),
      .setup_table_eye        (setup_table_eye),
      .setup_table_both       (setup_table_both),
      .setup_table_bank       (setup_table_bank),
      .setup_table_layer      (setup_table_layer),
      .setup_table_word       (setup_table_word),
      .setup_table_data       (setup_table_data),
      .setup_eye_ready        (setup_eye_ready),
      .setup_eye_slice        (setup_eye_slice),
      .setup_eye_bank         (setup_eye_bank)
  );

  for (genvar eye = 0; eye < EYES; eye++) begin : g_table_write
    assign setup_table_eye_write[eye] = setup_table_write &&
        (setup_table_both || (setup_table_eye == 1'(eye)));
  end

  // ---------------------------------------------------------------------------
  // Grid fetch
  // ---------------------------------------------------------------------------
  logic                                              grid_axi_req_valid;
  logic                                              axi_grid_req_ready;
  slv_read_req_t                                     grid_axi_req;
  logic           [      EYES-1:0][       SLICE_W:0] grid_eye_rows_loaded;
  logic           [      EYES-1:0]                   raygen_grid_read;
  logic           [      EYES-1:0][     SLICE_W-1:0] raygen_grid_slice;
  logic           [      EYES-1:0][GRID_POINT_W-1:0] raygen_grid_point;
  slv_ray_t       [      EYES-1:0][             1:0] grid_raygen_corner;
  logic           [      EYES-1:0]                   binner_grid_read;
  logic           [      EYES-1:0][     SLICE_W-1:0] binner_grid_slice;
  logic           [      EYES-1:0][GRID_POINT_W-1:0] binner_grid_point;
  slv_ray_t       [      EYES-1:0][             1:0] grid_binner_corner;
  logic           [      EYES-1:0]                   eye_grid_slice_done;

  // ---------------------------------------------------------------------------
  // AXI read
  // ---------------------------------------------------------------------------
  logic           [REQUESTERS-1:0]                   unit_axi_req_valid;
  logic           [REQUESTERS-1:0]                   axi_unit_req_ready;
  slv_read_req_t  [REQUESTERS-1:0]                   unit_axi_req;
  logic           [REQUESTERS-1:0]                   axi_unit_beat_valid;
  slv_read_beat_t                                    axi_unit_beat;
  logic                                              axi_event_error;
  logic                                              axi_event_protocol;

  slv_grid_fetch #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_grid_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cdc_grid_global       (cdc_core_active.general),
      .frame_grid_frame_start(frame_grid_frame_start),
      .eye_grid_slice_done   (eye_grid_slice_done),
      .grid_axi_req_valid    (grid_axi_req_valid),
      .axi_grid_req_ready    (axi_grid_req_ready),
      .grid_axi_req          (grid_axi_req),
      .axi_grid_beat_valid   (axi_unit_beat_valid[GRID_REQUESTER]),
      .axi_grid_beat         (axi_unit_beat),
      .grid_eye_rows_loaded  (grid_eye_rows_loaded),
      .raygen_grid_read      (raygen_grid_read),
      .raygen_grid_slice     (raygen_grid_slice),
      .raygen_grid_point     (raygen_grid_point),
      .grid_raygen_corner    (grid_raygen_corner),
      .binner_grid_read      (binner_grid_read),
      .binner_grid_slice     (binner_grid_slice),
      .binner_grid_point     (binner_grid_point),
      .grid_binner_corner    (grid_binner_corner)
  );

  // ---------------------------------------------------------------------------
  // Eye pipelines
  // ---------------------------------------------------------------------------
  logic          [EYES-1:0][LANE_LIMIT-1:0] fetch_axi_req_valid;
  slv_read_req_t [EYES-1:0][LANE_LIMIT-1:0] fetch_axi_req;
  logic          [EYES-1:0][   TDATA_W-1:0] eye_tdata;
  logic          [EYES-1:0]                 eye_tvalid;
  logic          [EYES-1:0]                 eye_tready;
  logic          [EYES-1:0]                 eye_tuser;
  logic          [EYES-1:0]                 eye_tlast;
  logic          [EYES-1:0][           3:0] eye_event_drops;
  logic          [EYES-1:0]                 eye_event_underflow;

  assign eye_tready = {right_tready, left_tready};

  for (genvar eye = 0; eye < EYES; eye++) begin : g_eye
    logic          [LANES_PER_EYE-1:0] lane_req_valid;
    slv_read_req_t [LANES_PER_EYE-1:0] lane_req;

    slv_eye #(
        .EYE          (eye),
        .MAX_LAYERS   (MAX_LAYERS),
        .LANES_PER_EYE(LANES_PER_EYE),
        .CACHE_KIB    (CACHE_KIB),
        .MAX_WIDTH    (MAX_WIDTH)
    ) u_eye (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cdc_eye_active        (cdc_core_active),
        .cdc_eye_levels        (cdc_core_levels),
        .disp_line_start       (disp_line_start),
        .disp_line_index       (disp_line_index),
        .frame_eye_running     (frame_eye_running),
        .frame_eye_size_hold   (frame_eye_size_hold),
        .frame_eye_frame_start (frame_eye_frame_start),
        .frame_eye_frame_parity(frame_eye_frame_parity),
        .frame_eye_abandon     (frame_eye_abandon),
        .eye_frame_slice_done  (eye_frame_slice_done[eye]),
        .eye_frame_frame_done  (eye_frame_frame_done[eye]),
        .setup_table_write     (setup_table_eye_write[eye]),
        .setup_table_bank      (setup_table_bank),
        .setup_table_layer     (setup_table_layer),
        .setup_table_word      (setup_table_word),
        .setup_table_data      (setup_table_data),
        .setup_eye_ready       (setup_eye_ready[eye]),
        .setup_eye_slice       (setup_eye_slice),
        .setup_eye_bank        (setup_eye_bank),
        .grid_eye_rows_loaded  (grid_eye_rows_loaded[eye]),
        .raygen_grid_read      (raygen_grid_read[eye]),
        .raygen_grid_slice     (raygen_grid_slice[eye]),
        .raygen_grid_point     (raygen_grid_point[eye]),
        .grid_raygen_corner    (grid_raygen_corner[eye]),
        .binner_grid_read      (binner_grid_read[eye]),
        .binner_grid_slice     (binner_grid_slice[eye]),
        .binner_grid_point     (binner_grid_point[eye]),
        .grid_binner_corner    (grid_binner_corner[eye]),
        .eye_grid_slice_done   (eye_grid_slice_done[eye]),
        .fetch_axi_req_valid   (lane_req_valid),
        .axi_fetch_req_ready   (axi_unit_req_ready[eye*LANE_LIMIT+:LANES_PER_EYE]),
        .fetch_axi_req         (lane_req),
        .axi_fetch_beat_valid  (axi_unit_beat_valid[eye*LANE_LIMIT+:LANES_PER_EYE]),
        .axi_fetch_beat        (axi_unit_beat),
        .axis_tdata            (eye_tdata[eye]),
        .axis_tvalid           (eye_tvalid[eye]),
        .axis_tready           (eye_tready[eye]),
        .axis_tuser            (eye_tuser[eye]),
        .axis_tlast            (eye_tlast[eye]),
        .eye_event_drops       (eye_event_drops[eye]),
        .eye_event_underflow   (eye_event_underflow[eye])
    );

    // Unused lane requesters stay idle
    always_comb begin
      fetch_axi_req_valid[eye]                    = '0;
      fetch_axi_req[eye]                          = '0;
      fetch_axi_req_valid[eye][LANES_PER_EYE-1:0] = lane_req_valid;
      fetch_axi_req[eye][LANES_PER_EYE-1:0]       = lane_req;
    end
  end

  assign unit_axi_req_valid = {grid_axi_req_valid, fetch_axi_req_valid[1], fetch_axi_req_valid[0]};
  assign unit_axi_req       = {grid_axi_req, fetch_axi_req[1], fetch_axi_req[0]};
  assign axi_grid_req_ready = axi_unit_req_ready[GRID_REQUESTER];

  slv_axi_read #(
      .LANES_PER_EYE(LANES_PER_EYE)
  ) u_axi_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_axi_req_valid (unit_axi_req_valid),
      .axi_unit_req_ready (axi_unit_req_ready),
      .unit_axi_req       (unit_axi_req),
      .axi_unit_beat_valid(axi_unit_beat_valid),
      .axi_unit_beat      (axi_unit_beat),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arlock         (axi_arlock),
      .axi_arcache        (axi_arcache),
      .axi_arprot         (axi_arprot),
      .axi_arqos          (axi_arqos),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .axi_event_error    (axi_event_error),
      .axi_event_protocol (axi_event_protocol)
  );

  // ---------------------------------------------------------------------------
  // Streams and events
  // ---------------------------------------------------------------------------
  assign left_tdata   = eye_tdata[0];
  assign left_tvalid  = eye_tvalid[0];
  assign left_tuser   = eye_tuser[0];
  assign left_tlast   = eye_tlast[0];
  assign right_tdata  = eye_tdata[1];
  assign right_tvalid = eye_tvalid[1];
  assign right_tuser  = eye_tuser[1];
  assign right_tlast  = eye_tlast[1];

  always_comb begin
    core_cdc_events                = '0;
    core_cdc_events.frame          = frame_event_frame;
    core_cdc_events.late_pose      = frame_event_late_pose;
    core_cdc_events.late_slice     = frame_event_late_slice;
    core_cdc_events.drops          = eye_event_drops;
    core_cdc_events.underflow      = eye_event_underflow;
    core_cdc_events.axi_error      = axi_event_error;
    core_cdc_events.timing_error   = frame_event_timing_error;
    core_cdc_events.protocol_error = axi_event_protocol;
  end

endmodule
