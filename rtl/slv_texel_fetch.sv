// =============================================================================
// slv_texel_fetch.sv : tag pipeline, cache slices and latency FIFO of one eye
// =============================================================================

module slv_texel_fetch
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4,
    parameter int unsigned CACHE_KIB = 32
) (
    input logic clk,
    input logic rst_n,
    input logic frame_fetch_invalidate,

    // Samples from the lanes
    input  logic                               lane_fetch_valid,
    input  slv_pixel_tag_t                     lane_fetch_tag,
    input  slv_sample_t    [LANES_PER_EYE-1:0] lane_fetch_sample,
    output logic           [              2:0] fetch_raygen_credit,

    // Line reads, one requester per lane
    output logic           [LANES_PER_EYE-1:0] fetch_axi_req_valid,
    input  logic           [LANES_PER_EYE-1:0] axi_fetch_req_ready,
    output slv_read_req_t  [LANES_PER_EYE-1:0] fetch_axi_req,
    input  logic           [LANES_PER_EYE-1:0] axi_fetch_beat_valid,
    input  slv_read_beat_t                     axi_fetch_beat,

    // Pixel buffer space for the pixel at the FIFO head
    output logic           fetch_out_head_valid,
    output slv_pixel_tag_t fetch_out_head_tag,
    input  logic           out_fetch_ready,

    // Footprints to the filters
    output logic                               fetch_filter_valid,
    output slv_pixel_tag_t                     fetch_filter_tag,
    output slv_footprint_t [LANES_PER_EYE-1:0] fetch_filter_footprint
);

  localparam int unsigned LANES = LANES_PER_EYE;
  localparam int unsigned SLICE_BYTES = CACHE_KIB * 1024 / LANES;
  localparam int unsigned SLICE_LINES = (SLICE_BYTES / LINE_BYTES < 16) ? 16 : SLICE_BYTES / LINE_BYTES;
  localparam int unsigned RING_W = $clog2(FETCH_QUADS);
  localparam int unsigned ENTRY_COUNT_W = FETCH_ENTRY_W + 1;

  typedef struct packed {
    slv_pixel_tag_t                  tag;
    slv_sample_t [LANES-1:0] sample;
  } skid_entry_t;

  typedef struct packed {
    slv_pixel_tag_t                        tag;
    slv_fetch_sample_t [LANES-1:0] sample;
  } pixel_entry_t;

  localparam int unsigned SKID_W = $bits(skid_entry_t);
  localparam int unsigned PIXEL_ENTRY_W = $bits(pixel_entry_t);

  // ---------------------------------------------------------------------------
  // Skid buffer
  // ---------------------------------------------------------------------------
  skid_entry_t                             skid_push_entry;
  skid_entry_t                             skid_head;
  logic                                    skid_pop;
  logic                                    skid_full;
  logic                                    skid_empty;
  logic        [$clog2(SKID_PIXELS+1)-1:0] skid_count;

  assign skid_push_entry.tag    = lane_fetch_tag;
  assign skid_push_entry.sample = lane_fetch_sample;

  slv_fifo #(
      .WIDTH(SKID_W),
      .DEPTH(SKID_PIXELS)
  ) u_skid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lane_fetch_valid),
      .push_data(skid_push_entry),
      .pop      (skid_pop),
      .pop_data (skid_head),
      .full     (skid_full),
      .empty    (skid_empty),
      .count    (skid_count)
  );

  assign fetch_raygen_credit = {2'b00, skid_pop};

  // ---------------------------------------------------------------------------
  // Quad gather
  // ---------------------------------------------------------------------------
  logic                             gather_valid;
  logic                             quad_accept;
  slv_pixel_tag_t       [      3:0] gather_tag;
  slv_fetch_lookups_t   [LANES-1:0] gather_lookups;
  slv_fetch_quad_lane_t [LANES-1:0] gather_quad;

  slv_fetch_gather #(
      .LANES_PER_EYE(LANES)
  ) u_gather (
      .clk                 (clk),
      .rst_n               (rst_n),
      .skid_gather_valid   (!skid_empty),
      .skid_gather_tag     (skid_head.tag),
      .skid_gather_sample  (skid_head.sample),
      .gather_skid_pop     (skid_pop),
      .gather_issue_valid  (gather_valid),
      .issue_gather_accept (quad_accept),
      .gather_issue_tag    (gather_tag),
      .gather_issue_lookups(gather_lookups),
      .gather_issue_quad   (gather_quad)
  );

  // ---------------------------------------------------------------------------
  // Lookup issue
  // ---------------------------------------------------------------------------
  logic                                   advance;
  logic               [        LANES-1:0] lane_stall;
  logic               [        LANES-1:0] lane_busy;
  logic               [        LANES-1:0] lane_fills_idle;
  logic                                   issue_valid_q;
  logic               [ENTRY_COUNT_W-1:0] issue_index_q;
  logic               [ENTRY_COUNT_W-1:0] issue_total_q;
  logic               [       RING_W-1:0] issue_ring_q;
  logic                                   issue_frame_q;
  slv_fetch_lookups_t [        LANES-1:0] issue_lookups_q;
  logic                                   issue_hold;
  logic                                   issue_fire;
  logic                                   issue_last;
  logic                                   issue_free;
  logic               [ENTRY_COUNT_W-1:0] quad_total;
  logic               [  FETCH_QUADS-1:0] ring_valid_q;
  logic               [       RING_W-1:0] ring_alloc_q;

  assign advance    = (lane_stall == '0);
  assign issue_fire = issue_valid_q && advance && !issue_hold;
  assign issue_last = (issue_index_q + ENTRY_COUNT_W'(1) == issue_total_q);
  assign issue_free = !issue_valid_q || (issue_fire && issue_last);
  assign quad_accept = gather_valid && issue_free && !ring_valid_q[ring_alloc_q];

  // A quad with no lookups still takes one issue slot to carry its marker
  always_comb begin
    quad_total = ENTRY_COUNT_W'(1);
    for (int lane = 0; lane < LANES; lane++) begin
      if (gather_lookups[lane].entries > quad_total) begin
        quad_total = gather_lookups[lane].entries;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_index_q <= '0;
      issue_total_q <= '0;
      issue_ring_q  <= '0;
      issue_frame_q <= 1'b0;
    end else if (quad_accept) begin
      issue_valid_q <= 1'b1;
      issue_index_q <= '0;
      issue_total_q <= quad_total;
      issue_ring_q  <= ring_alloc_q;
      issue_frame_q <= gather_tag[0].frame;
    end else if (issue_fire) begin
      issue_valid_q <= !issue_last;
      issue_index_q <= issue_index_q + ENTRY_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (quad_accept) begin
      issue_lookups_q <= gather_lookups;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame invalidation
  // ---------------------------------------------------------------------------
  // The first quad of a new frame waits at the issue stage until the lookups
  // and fills ahead of it have drained, then every tag is dropped at once.
  // Samples still in the latency FIFO keep their lines through their counts.
  logic invalidate_pending_q;
  logic last_frame_q;
  logic last_frame_known_q;
  logic new_frame_quad;
  logic invalidate;

  assign new_frame_quad = issue_valid_q && (issue_index_q == '0) &&
                          (!last_frame_known_q || (issue_frame_q != last_frame_q));
  assign issue_hold = invalidate_pending_q && new_frame_quad;
  assign invalidate     = invalidate_pending_q && (lane_busy == '0) && (&lane_fills_idle) &&
                          (!issue_valid_q || new_frame_quad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalidate_pending_q <= 1'b0;
    end else if (frame_fetch_invalidate || invalidate) begin
      invalidate_pending_q <= frame_fetch_invalidate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_frame_q       <= 1'b0;
      last_frame_known_q <= 1'b0;
    end else if (issue_fire && (issue_index_q == '0)) begin
      last_frame_q       <= issue_frame_q;
      last_frame_known_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue markers beside the tag pipelines
  // ---------------------------------------------------------------------------
  logic              marker_valid_s1;
  logic              marker_last_s1;
  logic [RING_W-1:0] marker_ring_s1;
  logic              marker_valid_s2;
  logic              marker_last_s2;
  logic [RING_W-1:0] marker_ring_s2;
  logic              marker_done_s3;
  logic [RING_W-1:0] marker_ring_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_valid_s1 <= 1'b0;
      marker_last_s1  <= 1'b0;
      marker_ring_s1  <= '0;
      marker_valid_s2 <= 1'b0;
      marker_last_s2  <= 1'b0;
      marker_ring_s2  <= '0;
      marker_ring_s3  <= '0;
    end else if (advance) begin
      marker_valid_s1 <= issue_fire;
      marker_last_s1  <= issue_last;
      marker_ring_s1  <= issue_ring_q;
      marker_valid_s2 <= marker_valid_s1;
      marker_last_s2  <= marker_last_s1;
      marker_ring_s2  <= marker_ring_s1;
      marker_ring_s3  <= marker_ring_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_done_s3 <= 1'b0;
    end else begin
      marker_done_s3 <= advance && marker_valid_s2 && marker_last_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Quad ring between lookup and the latency FIFO
  // ---------------------------------------------------------------------------
  logic [FETCH_QUADS-1:0] ring_done_q;
  slv_pixel_tag_t [FETCH_QUADS-1:0][3:0] ring_tag_q;
  slv_fetch_quad_lane_t [FETCH_QUADS-1:0][LANES-1:0] ring_quad_q;
  logic [FETCH_QUADS-1:0][LANES-1:0][3:0][3:0][FETCH_SLOT_W-1:0] ring_slot_q;
  logic [FETCH_QUADS-1:0][LANES-1:0][3:0][FETCH_SEQ_W-1:0] ring_needed_q;
  logic [FETCH_QUADS-1:0][LANES-1:0][3:0] ring_wait_q;
  logic [RING_W-1:0] ring_write_q;
  logic [1:0] write_pixel_q;
  logic write_pixel;
  logic write_quad_done;
  logic latency_full;

  logic [LANES-1:0] result_valid;
  logic [LANES-1:0][FETCH_SLOT_W-1:0] result_slot;
  logic [LANES-1:0] result_wait;
  logic [LANES-1:0][FETCH_SEQ_W-1:0] result_needed;
  logic [LANES-1:0][3:0] result_pixels;
  logic [LANES-1:0][FETCH_ENTRY_W-1:0] result_entry;

  assign write_pixel     = ring_valid_q[ring_write_q] && ring_done_q[ring_write_q] && !latency_full;
  assign write_quad_done = write_pixel && (write_pixel_q == 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_alloc_q  <= '0;
      ring_write_q  <= '0;
      write_pixel_q <= '0;
    end else begin
      if (quad_accept) begin
        ring_alloc_q <= ring_alloc_q + RING_W'(1);
      end
      if (write_pixel) begin
        write_pixel_q <= write_pixel_q + 2'd1;
      end
      if (write_quad_done) begin
        ring_write_q <= ring_write_q + RING_W'(1);
      end
    end
  end

  for (genvar quad = 0; quad < FETCH_QUADS; quad++) begin : g_ring
    logic allocate;
    logic retire;

    assign allocate = quad_accept && (ring_alloc_q == RING_W'(quad));
    assign retire   = write_quad_done && (ring_write_q == RING_W'(quad));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_valid_q[quad] <= 1'b0;
        ring_done_q[quad]  <= 1'b0;
      end else begin
        if (allocate || retire) begin
          ring_valid_q[quad] <= allocate;
        end
        if (allocate || (marker_done_s3 && (marker_ring_s3 == RING_W'(quad)))) begin
          ring_done_q[quad] <= !allocate;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        ring_tag_q[quad]  <= gather_tag;
        ring_quad_q[quad] <= gather_quad;
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic result;

      assign result = result_valid[lane] && (marker_ring_s3 == RING_W'(quad));

      for (genvar pixel = 0; pixel < 4; pixel++) begin : g_pixel
        logic newer;

        assign newer = !ring_wait_q[quad][lane][pixel] ||
            !(result_needed[lane] - ring_needed_q[quad][lane][pixel] >= FETCH_SEQ_W'(2 ** (FETCH_SEQ_W - 1)));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ring_wait_q[quad][lane][pixel]   <= 1'b0;
            ring_needed_q[quad][lane][pixel] <= '0;
          end else if (allocate) begin
            ring_wait_q[quad][lane][pixel]   <= 1'b0;
            ring_needed_q[quad][lane][pixel] <= '0;
          end else if (result && result_wait[lane] && result_pixels[lane][pixel] && newer) begin
            ring_wait_q[quad][lane][pixel]   <= 1'b1;
            ring_needed_q[quad][lane][pixel] <= result_needed[lane];
          end
        end

        for (genvar texel = 0; texel < 4; texel++) begin : g_texel
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              ring_slot_q[quad][lane][pixel][texel] <= '0;
            end else if (allocate) begin
              ring_slot_q[quad][lane][pixel][texel] <= '0;
            end else if (result && (ring_quad_q[quad][lane].texel_entry[pixel][texel] ==
                                    result_entry[lane])) begin
              ring_slot_q[quad][lane][pixel][texel] <= result_slot[lane];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latency FIFO
  // ---------------------------------------------------------------------------
  pixel_entry_t                                latency_push_entry;
  pixel_entry_t                                head;
  logic                                        latency_empty;
  logic         [$clog2(LATENCY_PIXELS+1)-1:0] latency_count;
  logic                                        head_pop;

  always_comb begin
    latency_push_entry.tag = ring_tag_q[ring_write_q][write_pixel_q];
    for (int lane = 0; lane < LANES; lane++) begin
      latency_push_entry.sample[lane].payload =
          ring_quad_q[ring_write_q][lane].payload[write_pixel_q];
      latency_push_entry.sample[lane].wait_fill = ring_wait_q[ring_write_q][lane][write_pixel_q];
      latency_push_entry.sample[lane].release_needed = ring_needed_q[ring_write_q][lane][write_pixel_q];
      latency_push_entry.sample[lane].slot = ring_slot_q[ring_write_q][lane][write_pixel_q];
    end
  end

  slv_fifo #(
      .WIDTH(PIXEL_ENTRY_W),
      .DEPTH(LATENCY_PIXELS)
  ) u_latency_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (write_pixel),
      .push_data(latency_push_entry),
      .pop      (head_pop),
      .pop_data (head),
      .full     (latency_full),
      .empty    (latency_empty),
      .count    (latency_count)
  );

  // ---------------------------------------------------------------------------
  // Head release check
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]                  lane_released;
  logic [LANES-1:0][FETCH_SEQ_W-1:0] release_count;
  logic                              head_released;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_release
    logic [FETCH_SEQ_W-1:0] ahead;

    assign ahead = release_count[lane] - head.sample[lane].release_needed;
    assign lane_released[lane] = !head.sample[lane].wait_fill || !ahead[FETCH_SEQ_W-1];
  end

  assign head_released        = !latency_empty && (&lane_released);
  assign fetch_out_head_valid = head_released;
  assign fetch_out_head_tag   = head.tag;
  assign head_pop             = head_released && out_fetch_ready;

  // ---------------------------------------------------------------------------
  // Lanes: tags, fills and banks
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][3:0]                   exit_drop_q;
  logic [LANES-1:0][3:0][FETCH_SLOT_W-1:0] exit_slot_q;
  logic [LANES-1:0][3:0][     TEXEL_W-1:0] lane_texel;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                                   tag_fill_alloc;
    logic               [  LINE_ADDR_W-1:0] tag_fill_line;
    logic               [ FETCH_SLOT_W-1:0] tag_fill_slot;
    logic                                   fill_tag_release;
    logic               [ FETCH_SLOT_W-1:0] fill_tag_release_slot;
    logic                                   fill_tag_release_error;
    logic                                   fill_slice_write;
    logic               [ FETCH_SLOT_W-1:0] fill_slice_slot;
    logic               [              1:0] fill_slice_row;
    logic               [   AXI_DATA_W-1:0] fill_slice_data;
    logic               [  SLICE_LINES-1:0] tag_slice_zero;
    logic               [FETCH_ENTRY_W-1:0] issue_entry;
    logic                                   issue_lookup;
    slv_fetch_payload_t                     head_payload;
    logic                                   cross_x;
    logic                                   cross_y;

    assign issue_entry  = issue_index_q[FETCH_ENTRY_W-1:0];
    assign issue_lookup = issue_fire && (issue_index_q < issue_lookups_q[lane].entries);

    slv_fetch_tag #(
        .SLICE_LINES(SLICE_LINES)
    ) u_tag (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .frame_tag_invalidate  (invalidate),
        .issue_tag_advance     (advance),
        .issue_tag_valid       (issue_lookup),
        .issue_tag_line        (issue_lookups_q[lane].line[issue_entry]),
        .issue_tag_pixels      (issue_lookups_q[lane].pixels[issue_entry]),
        .issue_tag_entry       (issue_entry),
        .tag_issue_stall       (lane_stall[lane]),
        .tag_issue_busy        (lane_busy[lane]),
        .tag_quad_valid_s3     (result_valid[lane]),
        .tag_quad_slot_s3      (result_slot[lane]),
        .tag_quad_wait_s3      (result_wait[lane]),
        .tag_quad_needed_s3    (result_needed[lane]),
        .tag_quad_pixels_s3    (result_pixels[lane]),
        .tag_quad_entry_s3     (result_entry[lane]),
        .tag_fill_alloc        (tag_fill_alloc),
        .tag_fill_line         (tag_fill_line),
        .tag_fill_slot         (tag_fill_slot),
        .fill_tag_release      (fill_tag_release),
        .fill_tag_release_slot (fill_tag_release_slot),
        .fill_tag_release_error(fill_tag_release_error),
        .exit_tag_drop         (exit_drop_q[lane]),
        .exit_tag_slot         (exit_slot_q[lane]),
        .tag_exit_released     (release_count[lane]),
        .tag_slice_zero        (tag_slice_zero),
        .tag_fills_idle        (lane_fills_idle[lane])
    );

    slv_fetch_fill #(
        .SLICE_LINES(SLICE_LINES)
    ) u_fill (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .tag_fill_alloc        (tag_fill_alloc),
        .tag_fill_line         (tag_fill_line),
        .tag_fill_slot         (tag_fill_slot),
        .fetch_axi_req_valid   (fetch_axi_req_valid[lane]),
        .axi_fetch_req_ready   (axi_fetch_req_ready[lane]),
        .fetch_axi_req         (fetch_axi_req[lane]),
        .axi_fetch_beat_valid  (axi_fetch_beat_valid[lane]),
        .axi_fetch_beat        (axi_fetch_beat),
        .fill_slice_write      (fill_slice_write),
        .fill_slice_slot       (fill_slice_slot),
        .fill_slice_row        (fill_slice_row),
        .fill_slice_data       (fill_slice_data),
        .fill_tag_release      (fill_tag_release),
        .fill_tag_release_slot (fill_tag_release_slot),
        .fill_tag_release_error(fill_tag_release_error)
    );

    assign head_payload = head.sample[lane].payload;

    slv_fetch_slice #(
        .SLICE_LINES(SLICE_LINES)
    ) u_slice (
        .clk              (clk),
        .rst_n            (rst_n),
        .fill_slice_write (fill_slice_write),
        .fill_slice_slot  (fill_slice_slot),
        .fill_slice_row   (fill_slice_row),
        .fill_slice_data  (fill_slice_data),
        .exit_slice_read  (head_pop),
        .exit_slice_slot  (head.sample[lane].slot),
        .exit_slice_column(head_payload.column),
        .exit_slice_row   (head_payload.row),
        .tag_slice_zero   (tag_slice_zero),
        .slice_exit_texel (lane_texel[lane])
    );

    // Counts fall one cycle after the bank read
    assign cross_x = head_payload.hit && (head_payload.frac_x != '0) && (head_payload.column == 3'd7);
    assign cross_y = head_payload.hit && (head_payload.frac_y != '0) && (head_payload.row == 2'd3);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        exit_drop_q[lane] <= '0;
        exit_slot_q[lane] <= '0;
      end else begin
        exit_drop_q[lane] <= head_pop ? {cross_x && cross_y, cross_y, cross_x, head_payload.hit} : 4'b0000;
        if (head_pop) begin
          exit_slot_q[lane] <= head.sample[lane].slot;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Footprints
  // ---------------------------------------------------------------------------
  logic                           read_valid_q;
  slv_pixel_tag_t                 read_tag_q;
  slv_fetch_payload_t [LANES-1:0] read_payload_q;
  logic                           filter_valid_q;
  slv_pixel_tag_t                 filter_tag_q;
  slv_footprint_t     [LANES-1:0] filter_footprint_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q   <= 1'b0;
      filter_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= head_pop;
      filter_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag_q     <= '0;
      read_payload_q <= '0;
    end else if (head_pop) begin
      read_tag_q <= head.tag;
      for (int lane = 0; lane < LANES; lane++) begin
        read_payload_q[lane] <= head.sample[lane].payload;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_tag_q       <= '0;
      filter_footprint_q <= '0;
    end else if (read_valid_q) begin
      filter_tag_q <= read_tag_q;
      for (int lane = 0; lane < LANES; lane++) begin
        filter_footprint_q[lane].hit    <= read_payload_q[lane].hit;
        filter_footprint_q[lane].attr   <= read_payload_q[lane].attr;
        filter_footprint_q[lane].rank   <= read_payload_q[lane].rank;
        filter_footprint_q[lane].frac_x <= read_payload_q[lane].frac_x;
        filter_footprint_q[lane].frac_y <= read_payload_q[lane].frac_y;
        filter_footprint_q[lane].texel  <= lane_texel[lane];
      end
    end
  end

  assign fetch_filter_valid     = filter_valid_q;
  assign fetch_filter_tag       = filter_tag_q;
  assign fetch_filter_footprint = filter_footprint_q;

endmodule
