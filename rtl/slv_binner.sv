// =============================================================================
// slv_binner.sv : conservative cell binning of layers for one eye
// =============================================================================

module slv_binner
  import slv_pkg::*;
  import slv_binner_pkg::*;
#(
    parameter int unsigned EYE = 0,
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned LANES_PER_EYE = 4
) (
    input logic     clk,
    input logic     rst_n,
    input slv_cfg_t cdc_eye_active,
    input logic     frame_eye_frame_start,

    // Transforms of a slice are complete
    input logic               setup_binner_ready,
    input logic [SLICE_W-1:0] setup_binner_slice,
    input logic               setup_binner_bank,

    // Grid
    input  logic     [       SLICE_W:0] grid_binner_rows_loaded,
    output logic                        binner_grid_read,
    output logic     [     SLICE_W-1:0] binner_grid_slice,
    output logic     [GRID_POINT_W-1:0] binner_grid_point,
    input  slv_ray_t [             1:0] grid_binner_corner,

    // Transform table
    output logic                           binner_table_read,
    output logic                           binner_table_bank,
    output logic             [LAYER_W-1:0] binner_table_layer,
    input  slv_table_entry_t               table_binner_entry,

    // Cell lists to the ray generator: per bank the slice and the cells listed so far
    output logic           [       1:0]              binner_raygen_bank_valid,
    output logic           [       1:0][SLICE_W-1:0] binner_raygen_bank_slice,
    output logic           [       1:0][   CELL_W:0] binner_raygen_bank_listed,
    input  logic                                     raygen_binner_release,
    input  logic                                     raygen_binner_release_bank,
    input  logic                                     raygen_binner_read,
    input  logic                                     raygen_binner_bank,
    input  logic           [CELL_W-1:0]              raygen_binner_cell,
    output slv_cell_list_t                           binner_raygen_cell_list,

    // Layers dropped in one cell, beyond the fourth
    output logic [3:0] binner_event_drops
);

  localparam int unsigned SLOT_W = $clog2(MAX_LAYERS);
  localparam int unsigned SLOT_COUNT_W = $clog2(MAX_LAYERS + 1);
  localparam int unsigned LIST_DEPTH = 2 * (1 << CELL_W);
  // Step register and the six stages of the layer test
  localparam int unsigned TEST_LATENCY = 7;

  typedef enum logic [3:0] {
    CELL_IDLE,
    CELL_PREP,
    CELL_FIRST_POINT,
    CELL_FIRST_LOWER,
    CELL_POINT,
    CELL_BOX,
    CELL_TEST,
    CELL_DRAIN,
    CELL_PACK
  } cell_state_e;

  typedef struct packed {
    logic               bank;
    logic [SLICE_W-1:0] slice;
  } slice_job_t;

  cell_state_e               state_q;
  logic                      bank_q;
  logic        [SLICE_W-1:0] slice_q;
  logic        [ CELL_W-1:0] cell_q;
  logic        [ CELL_W-1:0] last_cell_q;

  // ---------------------------------------------------------------------------
  // Slices waiting for their bank and grid rows
  // ---------------------------------------------------------------------------
  // Records still in the pipeline at a frame start belong to no slice, and
  // are dropped until it has drained. The wait also covers a full round of
  // the layer extents, which follow the new layer table.
  localparam int unsigned EXTENT_ROUND = MAX_LAYERS + EXTENT_LATENCY;
  localparam int unsigned FLUSH_CYCLES = (PREP_LATENCY > EXTENT_ROUND) ? PREP_LATENCY + 1 :
      EXTENT_ROUND + 1;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_CYCLES + 1);

  logic [FLUSH_W-1:0] flush_q;
  logic               record_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= '0;
    end else if (frame_eye_frame_start) begin
      flush_q <= FLUSH_W'(FLUSH_CYCLES);
    end else if (flush_q != '0) begin
      flush_q <= flush_q - FLUSH_W'(1);
    end
  end

  // At most one slice waits while another is binned
  slice_job_t [1:0] job_q;
  logic       [1:0] job_valid_q;
  slice_job_t       job_head;
  logic             job_empty;
  logic             slice_start;

  assign job_head  = job_q[0];
  assign job_empty = !job_valid_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
    end else if (frame_eye_frame_start) begin
      job_valid_q <= '0;
    end else begin
      unique case ({
        setup_binner_ready, slice_start
      })
        2'b10: begin
          if (!job_valid_q[0]) begin
            job_valid_q[0] <= 1'b1;
          end else begin
            job_valid_q[1] <= 1'b1;
          end
        end
        2'b01:   job_valid_q <= {1'b0, job_valid_q[1]};
        2'b11:   job_valid_q <= {job_valid_q[1], 1'b1};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case ({
      setup_binner_ready, slice_start
    })
      2'b10: begin
        if (!job_valid_q[0]) begin
          job_q[0] <= {setup_binner_bank, setup_binner_slice};
        end else begin
          job_q[1] <= {setup_binner_bank, setup_binner_slice};
        end
      end
      2'b01:   job_q[0] <= job_q[1];
      2'b11:   job_q[0] <= job_valid_q[1] ? job_q[1] : {setup_binner_bank, setup_binner_slice};
      default: ;
    endcase
    if (setup_binner_ready && slice_start && job_valid_q[1]) begin
      job_q[1] <= {setup_binner_bank, setup_binner_slice};
    end
  end

  assign slice_start = (state_q == CELL_IDLE) && !job_empty && !frame_eye_frame_start &&
                       (flush_q == '0) &&
                       !binner_raygen_bank_valid[job_head.bank] &&
                       (grid_binner_rows_loaded > {1'b0, job_head.slice} + (SLICE_W + 1)'(1));

  // ---------------------------------------------------------------------------
  // Cell list banks
  // ---------------------------------------------------------------------------
  logic           list_write;
  slv_cell_list_t list_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        binner_raygen_bank_valid[bank]  <= 1'b0;
        binner_raygen_bank_slice[bank]  <= '0;
        binner_raygen_bank_listed[bank] <= '0;
      end else if (frame_eye_frame_start) begin
        binner_raygen_bank_valid[bank]  <= 1'b0;
        binner_raygen_bank_listed[bank] <= '0;
      end else if (slice_start && (job_head.bank == 1'(bank))) begin
        binner_raygen_bank_valid[bank]  <= 1'b1;
        binner_raygen_bank_slice[bank]  <= job_head.slice;
        binner_raygen_bank_listed[bank] <= '0;
      end else begin
        if (raygen_binner_release && (raygen_binner_release_bank == 1'(bank))) begin
          binner_raygen_bank_valid[bank] <= 1'b0;
        end
        if (list_write && (bank_q == 1'(bank))) begin
          binner_raygen_bank_listed[bank] <= binner_raygen_bank_listed[bank] + (CELL_W + 1)'(1);
        end
      end
    end
  end

  slv_ram_1r1w #(
      .WIDTH($bits(slv_cell_list_t)),
      .DEPTH(LIST_DEPTH)
  ) u_lists (
      .clk    (clk),
      .wr_en  (list_write),
      .wr_addr({bank_q, cell_q}),
      .wr_data(list_data),
      .rd_en  (raygen_binner_read),
      .rd_addr({raygen_binner_bank, raygen_binner_cell}),
      .rd_data(binner_raygen_cell_list)
  );

  // ---------------------------------------------------------------------------
  // Layers this eye sees
  // ---------------------------------------------------------------------------
  logic [  MAX_LAYERS-1:0] visible;

  // Requests of the cylinder work on the shared table and grid ports
  logic                    cylinder_table_request;
  logic [     LAYER_W-1:0] cylinder_table_layer;
  logic                    cylinder_grid_request;
  logic [GRID_POINT_W-1:0] cylinder_grid_point;
  logic                    cell_grid_read;
  logic [      CELL_W+1:0] points_ready;
  logic                    any_cylinder_q;
  logic                    arc_ready;
  logic                    arc_listed;

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_visible
    assign visible[layer] = cdc_eye_active.layer[layer].enable &&
                            cdc_eye_active.layer[layer].eye_mask[EYE];
  end

  logic  [LAYER_LIMIT-1:0] visible_cylinders;
  fp32_t [LAYER_LIMIT-1:0] layer_radius;
  fp32_t [ MAX_LAYERS-1:0] layer_angle;
  fp32_t [ MAX_LAYERS-1:0] layer_aspect;

  for (genvar layer = 0; layer < LAYER_LIMIT; layer++) begin : g_cylinder_radius
    assign layer_radius[layer] = cdc_eye_active.layer[layer].size_a;
  end

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_cylinder_size
    assign layer_angle[layer]  = cdc_eye_active.layer[layer].size_b;
    assign layer_aspect[layer] = cdc_eye_active.layer[layer].size_c;
  end

  logic [MAX_LAYERS-1:0] layer_cylinder;

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_layer_kind
    assign layer_cylinder[layer] = cdc_eye_active.layer[layer].cylinder;
  end

  always_comb begin
    visible_cylinders = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      visible_cylinders[layer] = visible[layer] && cdc_eye_active.layer[layer].cylinder;
    end
  end

  // ---------------------------------------------------------------------------
  // Layer preparation: table read, then four corner phases per layer
  // ---------------------------------------------------------------------------
  logic       [  MAX_LAYERS-1:0] remaining_q;
  logic       [SLOT_COUNT_W-1:0] layer_count_q;
  logic       [SLOT_COUNT_W-1:0] records_q;
  logic       [      SLOT_W-1:0] load_slot_q;
  logic                          read_pending_q;
  logic       [     LAYER_W-1:0] read_layer_q;
  logic                          phase_active_q;
  logic       [     PHASE_W-1:0] phase_q;
  slv_mat34_t                    entry_q;
  logic       [     LAYER_W-1:0] entry_layer_q;
  logic       [      SLOT_W-1:0] entry_slot_q;
  logic       [     LAYER_W-1:0] next_layer;
  logic                          table_read;
  logic                          latch;
  logic                          cylinder_q;

  always_comb begin
    next_layer = '0;
    for (int layer = MAX_LAYERS - 1; layer >= 0; layer--) begin
      if (remaining_q[layer]) next_layer = LAYER_W'(layer);
    end
  end

  // The next layer's entry lands as the current layer enters its last phase.
  // Layer records go first, because the cylinder work would otherwise hold the
  // port for every point it runs ahead. It keeps three reads in four.
  assign table_read = (|remaining_q) && !read_pending_q &&
                      (!phase_active_q || (phase_q == PHASE_W'(PHASES - 2)));
  assign latch = read_pending_q;

  assign binner_table_read = table_read || cylinder_table_request;
  assign binner_table_bank = bank_q;
  assign binner_table_layer = table_read ? next_layer : cylinder_table_layer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q    <= '0;
      layer_count_q  <= '0;
      load_slot_q    <= '0;
      read_pending_q <= 1'b0;
      read_layer_q   <= '0;
      phase_active_q <= 1'b0;
      phase_q        <= '0;
    end else if (frame_eye_frame_start) begin
      remaining_q    <= '0;
      read_pending_q <= 1'b0;
      phase_active_q <= 1'b0;
      phase_q        <= '0;
    end else if (slice_start) begin
      remaining_q   <= visible;
      layer_count_q <= SLOT_COUNT_W'($countones(visible));
      load_slot_q   <= '0;
    end else begin
      read_pending_q <= table_read;
      if (table_read) begin
        remaining_q[SLOT_W'(next_layer)] <= 1'b0;
        read_layer_q                     <= next_layer;
      end
      if (latch) begin
        phase_active_q <= 1'b1;
        phase_q        <= '0;
        load_slot_q    <= load_slot_q + SLOT_W'(1);
      end else if (phase_active_q) begin
        phase_q <= phase_q + PHASE_W'(1);
        if (phase_q == PHASE_W'(PHASES - 1)) begin
          phase_active_q <= 1'b0;
        end
      end
    end
  end

  // Layer extents and kind are taken with the entry, for timing
  extent_t        [ MAX_LAYERS-1:0] extent;
  limit_t         [ MAX_LAYERS-1:0] extent_limit;
  limit_t         [LAYER_LIMIT-1:0] layer_limit;
  slv_layer_cfg_t                   read_cfg;
  extent_t                          extent_q;
  fp32_t                            near_z_q;
  logic                             opaque_q;

  // Layers beyond the build have no cylinders to test
  always_comb begin
    layer_limit                 = '0;
    layer_limit[MAX_LAYERS-1:0] = extent_limit;
  end

  slv_binner_extent #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_extent (
      .clk           (clk),
      .rst_n         (rst_n),
      .layer_cylinder(layer_cylinder),
      .layer_size_a  (layer_radius[MAX_LAYERS-1:0]),
      .layer_size_b  (layer_angle),
      .layer_size_c  (layer_aspect),
      .extent        (extent),
      .limit         (extent_limit)
  );

  assign read_cfg = cdc_eye_active.layer[read_layer_q];

  always_ff @(posedge clk) begin
    if (latch) begin
      entry_q <= table_binner_entry.bound;
      entry_layer_q <= read_layer_q;
      entry_slot_q <= load_slot_q;
      extent_q <= extent[SLOT_W'(read_layer_q)];
      near_z_q <= read_cfg.cylinder ? {!read_cfg.size_a[31], read_cfg.size_a[30:0]} : FP32_ZERO;
      opaque_q <= !read_cfg.use_alpha;
      cylinder_q <= read_cfg.cylinder;
    end
  end

  // Matrix columns: layer x, y and z axes, then the layer origin
  slv_vec3_t column_origin;
  slv_vec3_t column_x;
  slv_vec3_t column_y;
  slv_vec3_t column_z;

  assign column_x      = '{x: entry_q[0][0], y: entry_q[1][0], z: entry_q[2][0]};
  assign column_y      = '{x: entry_q[0][1], y: entry_q[1][1], z: entry_q[2][1]};
  assign column_z      = '{x: entry_q[0][2], y: entry_q[1][2], z: entry_q[2][2]};
  assign column_origin = '{x: entry_q[0][3], y: entry_q[1][3], z: entry_q[2][3]};

  logic                       record_valid;
  logic          [SLOT_W-1:0] record_slot;
  layer_record_t              record;

  slv_binner_prep #(
      .SLOT_W(SLOT_W)
  ) u_prep (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (phase_active_q),
      .in_phase    (phase_q),
      .in_origin   (column_origin),
      .in_axis_x   (column_x),
      .in_axis_y   (column_y),
      .in_axis_z   (column_z),
      .in_extent   (extent_q),
      .in_near_z   (near_z_q),
      .in_slot     (entry_slot_q),
      .in_layer    (entry_layer_q),
      .in_opaque   (opaque_q),
      .in_cylinder (cylinder_q),
      .record_valid(record_valid),
      .record_slot (record_slot),
      .record      (record)
  );

  assign record_keep = record_valid && (flush_q == '0);

  // Opaque layers also get the cover test
  logic [MAX_LAYERS-1:0] slot_opaque_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q     <= '0;
      slot_opaque_q <= '0;
    end else if (slice_start || frame_eye_frame_start) begin
      records_q     <= '0;
      slot_opaque_q <= '0;
    end else if (record_keep) begin
      records_q                  <= records_q + SLOT_COUNT_W'(1);
      slot_opaque_q[record_slot] <= record.opaque;
    end
  end

  // ---------------------------------------------------------------------------
  // Layer records
  // ---------------------------------------------------------------------------
  logic                       record_read;
  logic          [SLOT_W-1:0] record_read_slot;
  layer_record_t              record_read_data;

  slv_ram_1r1w #(
      .WIDTH($bits(layer_record_t)),
      .DEPTH(MAX_LAYERS)
  ) u_records (
      .clk    (clk),
      .wr_en  (record_keep),
      .wr_addr(record_slot),
      .wr_data(record),
      .rd_en  (record_read),
      .rd_addr(record_read_slot),
      .rd_data(record_read_data)
  );

  // ---------------------------------------------------------------------------
  // Cell corners in fixed point
  // ---------------------------------------------------------------------------
  // One converter per axis takes the upper row in the cycle after the read
  // and the lower row, held from the read, in the next one
  localparam int unsigned POINT_LATENCY = FP_TO_FIXED_LATENCY + 1;

  logic                point_read_q;
  logic                point_lower_q;
  slv_ray_t            corner_lower_q;
  slv_ray_t            convert_in;
  tangent_t [1:0]      convert_out;
  tangent_t [1:0]      point_upper_q;
  tangent_t [1:0][1:0] point_fixed;
  box_t                point_new_q;
  box_t                point_old_q;
  logic                point_ready;

  assign binner_grid_slice = slice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_read_q  <= 1'b0;
      point_lower_q <= 1'b0;
    end else begin
      point_read_q  <= cell_grid_read;
      point_lower_q <= point_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (point_read_q) begin
      corner_lower_q <= grid_binner_corner[1];
    end
  end

  assign convert_in = point_lower_q ? corner_lower_q : grid_binner_corner[0];

  for (genvar axis = 0; axis < 2; axis++) begin : g_point_axis
    /* verilator lint_off PINCONNECTEMPTY */
    slv_fp_to_fixed #(
        .INT_W (TANGENT_INT_W),
        .FRAC_W(POINT_FRAC_W)
    ) u_convert (
        .clk     (clk),
        .en      (1'b1),
        .a       ((axis == 0) ? convert_in.x : convert_in.y),
        .y       (convert_out[axis]),
        .overflow()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  logic [POINT_LATENCY-1:0] point_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_pipe_q <= '0;
    end else begin
      point_pipe_q <= {point_pipe_q[POINT_LATENCY-2:0], point_read_q};
    end
  end

  always_ff @(posedge clk) begin
    if (point_pipe_q[POINT_LATENCY-2]) begin
      point_upper_q <= convert_out;
    end
  end

  assign point_fixed[0] = point_upper_q;
  assign point_fixed[1] = convert_out;
  assign point_ready    = point_pipe_q[POINT_LATENCY-1];

  // Box of the four corners grown by the margin, built from the boxes of the
  // two rows at each grid point
  box_t cell_box;

  localparam tangent_t TANGENT_HIGH = {1'b0, {(TANGENT_W - 1) {1'b1}}};
  localparam tangent_t TANGENT_LOW = {1'b1, {(TANGENT_W - 1) {1'b0}}};

  function automatic tangent_t grow(tangent_t value, logic up);
    logic signed [TANGENT_W:0] wide;
    wide = up ? (TANGENT_W + 1)'(value) + (TANGENT_W + 1)'(MARGIN) :
                (TANGENT_W + 1)'(value) - (TANGENT_W + 1)'(MARGIN);
    if (wide > (TANGENT_W + 1)'(TANGENT_HIGH)) return TANGENT_HIGH;
    if (wide < (TANGENT_W + 1)'(TANGENT_LOW)) return TANGENT_LOW;
    return tangent_t'(wide);
  endfunction

  function automatic tangent_t least(tangent_t first, tangent_t second);
    return (first < second) ? first : second;
  endfunction

  function automatic tangent_t most(tangent_t first, tangent_t second);
    return (first > second) ? first : second;
  endfunction

  // The corners' box is registered before it is grown, for timing. It is
  // ready the cycle after the new point, one cycle before the test takes it.
  box_t cell_box_q;
  box_t corner_box_q;

  always_ff @(posedge clk) begin
    if (point_ready) begin
      point_new_q.x_min <= least(point_fixed[0][0], point_fixed[1][0]);
      point_new_q.x_max <= most(point_fixed[0][0], point_fixed[1][0]);
      point_new_q.y_min <= least(point_fixed[0][1], point_fixed[1][1]);
      point_new_q.y_max <= most(point_fixed[0][1], point_fixed[1][1]);
      point_old_q       <= point_new_q;
    end
    corner_box_q.x_min <= least(point_old_q.x_min, point_new_q.x_min);
    corner_box_q.x_max <= most(point_old_q.x_max, point_new_q.x_max);
    corner_box_q.y_min <= least(point_old_q.y_min, point_new_q.y_min);
    corner_box_q.y_max <= most(point_old_q.y_max, point_new_q.y_max);
  end

  assign cell_box.x_min = grow(corner_box_q.x_min, 1'b0);
  assign cell_box.x_max = grow(corner_box_q.x_max, 1'b1);
  assign cell_box.y_min = grow(corner_box_q.y_min, 1'b0);
  assign cell_box.y_max = grow(corner_box_q.y_max, 1'b1);

  // ---------------------------------------------------------------------------
  // Cell sequence
  // ---------------------------------------------------------------------------
  logic           [SLOT_COUNT_W-1:0] step_slot_q;
  logic                              step_cover_q;
  logic           [             3:0] wait_q;
  logic                              test_valid;
  logic                              test_cover;
  logic           [     LAYER_W-1:0] test_layer;
  logic                              test_pass;
  logic                              step_issue;
  logic                              step_last;
  logic                              pack_valid;
  slv_cell_list_t                    pack_list;
  logic           [             3:0] pack_drops;
  logic           [ LAYER_LIMIT-1:0] listed_q;
  logic           [ LAYER_LIMIT-1:0] cover_q;
  logic                              prep_done;

  assign prep_done  = !(|remaining_q) && !read_pending_q && !phase_active_q &&
                      (records_q == layer_count_q);
  assign step_issue = (state_q == CELL_TEST) && (step_slot_q < layer_count_q);
  assign step_last  = step_issue && (step_cover_q || !slot_opaque_q[SLOT_W'(step_slot_q)]) &&
                      (step_slot_q + SLOT_COUNT_W'(1) == layer_count_q);

  assign record_read = step_issue;
  assign record_read_slot = SLOT_W'(step_slot_q);

  // Cell corners go first, the cylinder work takes the other cycles
  assign cell_grid_read = (state_q == CELL_FIRST_POINT) || (state_q == CELL_POINT);
  assign binner_grid_read = cell_grid_read || cylinder_grid_request;
  assign binner_grid_point = !cell_grid_read ? cylinder_grid_point :
                             (state_q == CELL_FIRST_POINT) ? '0 :
                             GRID_POINT_W'(cell_q) + GRID_POINT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CELL_IDLE;
      bank_q       <= 1'b0;
      slice_q      <= '0;
      cell_q       <= '0;
      last_cell_q  <= '0;
      step_slot_q  <= '0;
      step_cover_q <= 1'b0;
      wait_q       <= '0;
    end else if (frame_eye_frame_start) begin
      state_q <= CELL_IDLE;
    end else begin
      unique case (state_q)
        CELL_IDLE: begin
          if (slice_start) begin
            state_q <= CELL_PREP;
            bank_q <= job_head.bank;
            slice_q <= job_head.slice;
            cell_q <= '0;
            last_cell_q <= CELL_W'((cdc_eye_active.general.width >> $clog2(
                CELL_SIZE
            )) - COORD_W'(1));
          end
        end
        CELL_PREP: begin
          if (prep_done) state_q <= CELL_FIRST_POINT;
        end
        CELL_FIRST_POINT: state_q <= CELL_FIRST_LOWER;
        CELL_FIRST_LOWER: state_q <= CELL_POINT;
        CELL_POINT: begin
          state_q <= CELL_BOX;
          wait_q  <= 4'(POINT_LATENCY + 1);
        end
        CELL_BOX: begin
          if (wait_q != 4'd0) begin
            wait_q <= wait_q - 4'd1;
          end else if (arc_ready) begin
            state_q      <= CELL_TEST;
            step_slot_q  <= '0;
            step_cover_q <= 1'b0;
          end
        end
        CELL_TEST: begin
          if (step_slot_q >= layer_count_q || step_last) begin
            state_q <= CELL_DRAIN;
            wait_q  <= 4'(TEST_LATENCY);
          end else if (!step_cover_q && slot_opaque_q[SLOT_W'(step_slot_q)]) begin
            step_cover_q <= 1'b1;
          end else begin
            step_cover_q <= 1'b0;
            step_slot_q  <= step_slot_q + SLOT_COUNT_W'(1);
          end
        end
        CELL_DRAIN: begin
          wait_q <= wait_q - 4'd1;
          if (wait_q == 4'd0) begin
            state_q <= CELL_PACK;
          end
        end
        CELL_PACK: begin
          if (pack_valid) begin
            if (cell_q == last_cell_q) begin
              state_q <= CELL_IDLE;
            end else begin
              state_q <= CELL_POINT;
              cell_q  <= cell_q + CELL_W'(1);
            end
          end
        end
        default:          state_q <= CELL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CELL_TEST && step_slot_q == '0 && !step_cover_q) begin
      cell_box_q <= cell_box;
    end
  end

  // ---------------------------------------------------------------------------
  // Cylinders seen from inside, by the reach of the corner rays
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_cylinder_q <= 1'b0;
    end else if (slice_start) begin
      any_cylinder_q <= |visible_cylinders;
    end
  end

  assign arc_ready = !any_cylinder_q || (points_ready >= {1'b0, cell_q} + (CELL_W + 2)'(2));

  slv_binner_cylinder u_cylinder (
      .clk          (clk),
      .rst_n        (rst_n),
      .layer_radius (layer_radius),
      .layer_limit  (layer_limit),
      .frame_start  (frame_eye_frame_start),
      .slice_start  (slice_start),
      .cylinders    (visible_cylinders),
      .last_cell    (CELL_W'((cdc_eye_active.general.width >> $clog2(CELL_SIZE)) - COORD_W'(1))),
      .cells_done   (binner_raygen_bank_listed[bank_q]),
      .table_request(cylinder_table_request),
      .table_layer  (cylinder_table_layer),
      .table_grant  (!table_read),
      .table_bound  (table_binner_entry.bound),
      .grid_request (cylinder_grid_request),
      .grid_point   (cylinder_grid_point),
      .grid_grant   (!cell_grid_read),
      .grid_corner  (grid_binner_corner),
      .points_ready (points_ready),
      .query_cell   (cell_q),
      .query_layer  (record_read_data.layer),
      .query_listed (arc_listed)
  );

  // ---------------------------------------------------------------------------
  // Per-cell tests
  // ---------------------------------------------------------------------------
  logic step_valid_q;
  logic step_cover_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q      <= 1'b0;
      step_cover_late_q <= 1'b0;
    end else begin
      step_valid_q      <= step_issue;
      step_cover_late_q <= step_cover_q;
    end
  end

  slv_binner_test u_test (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (step_valid_q),
      .in_cover     (step_cover_late_q),
      .in_record    (record_read_data),
      .in_arc_listed(arc_listed),
      .in_box       (cell_box_q),
      .out_valid    (test_valid),
      .out_cover    (test_cover),
      .out_layer    (test_layer),
      .out_pass     (test_pass)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
      cover_q  <= '0;
    end else if (state_q == CELL_BOX) begin
      listed_q <= '0;
      cover_q  <= '0;
    end else if (test_valid) begin
      if (test_cover) begin
        cover_q[test_layer] <= test_pass;
      end else begin
        listed_q[test_layer] <= test_pass;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Keep, drop and pack, then write the list
  // ---------------------------------------------------------------------------
  logic pack_start;

  assign pack_start = (state_q == CELL_DRAIN) && (wait_q == 4'd0);

  slv_binner_pack #(
      .LANES_PER_EYE(LANES_PER_EYE)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (pack_start),
      .in_first_cell(cell_q == '0),
      .in_listed    (listed_q),
      .in_cover     (cover_q),
      .out_valid    (pack_valid),
      .out_list     (pack_list),
      .out_drops    (pack_drops)
  );

  assign list_write = pack_valid && (state_q == CELL_PACK);
  assign list_data  = pack_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binner_event_drops <= '0;
    end else begin
      binner_event_drops <= list_write ? pack_drops : '0;
    end
  end

endmodule
