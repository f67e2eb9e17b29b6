// =============================================================================
// slv_fetch_gather.sv : quad assembly and line deduplication
// =============================================================================

module slv_fetch_gather
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) (
    input logic clk,
    input logic rst_n,

    // Pixels from the skid buffer
    input  logic                               skid_gather_valid,
    input  slv_pixel_tag_t                     skid_gather_tag,
    input  slv_sample_t    [LANES_PER_EYE-1:0] skid_gather_sample,
    output logic                               gather_skid_pop,

    // Whole quads to the lookup issue
    output logic                                     gather_issue_valid,
    input  logic                                     issue_gather_accept,
    output slv_pixel_tag_t       [              3:0] gather_issue_tag,
    output slv_fetch_lookups_t   [LANES_PER_EYE-1:0] gather_issue_lookups,
    output slv_fetch_quad_lane_t [LANES_PER_EYE-1:0] gather_issue_quad
);

  localparam int unsigned REFS = 4;
  localparam int unsigned LOW_W = TILE_ROW_W + 1;
  localparam int unsigned HIGH_W = LINE_ADDR_W - LOW_W;
  localparam int unsigned ENTRY_COUNT_W = FETCH_ENTRY_W + 1;
  localparam logic [ENTRY_COUNT_W-1:0] NO_ENTRIES = '0;

  typedef logic [ENTRY_COUNT_W-1:0] entry_count_t;

  // ---------------------------------------------------------------------------
  // Stage 0: pixel from the skid buffer
  // ---------------------------------------------------------------------------
  // The skid head is registered before the line adders, because its read
  // mux and a 33-bit add do not fit one clock together.
  logic                                                  pixel_valid_s0;
  slv_pixel_tag_t                                        pixel_tag_s0;
  slv_sample_t    [LANES_PER_EYE-1:0]                    sample_s0;
  logic                                                  load_s0;
  logic                                                  advance_s0;
  logic           [LANES_PER_EYE-1:0][REFS-1:1][LOW_W:0] low_sum_s0;
  logic                                                  load_s1;
  logic                                                  take_s1;

  assign load_s0         = !pixel_valid_s0 || load_s1;
  assign gather_skid_pop = skid_gather_valid && load_s0;
  assign advance_s0      = pixel_valid_s0 && load_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid_s0 <= 1'b0;
    end else if (load_s0) begin
      pixel_valid_s0 <= skid_gather_valid;
    end
  end

  // Low sums of the line and its three neighbours, whose carries stage 1 adds
  // into the high part. The skid head's read mux leaves room for 11 bits only.
  for (genvar lane = 0; lane < LANES_PER_EYE; lane++) begin : g_low_sum
    logic [LOW_W-1:0] line_low;
    logic [LOW_W-1:0] row_step;

    assign line_low = skid_gather_sample[lane].line[LOW_W-1:0];
    assign row_step = LOW_W'(skid_gather_sample[lane].tiles_per_row);

    always_ff @(posedge clk) begin
      if (gather_skid_pop) begin
        low_sum_s0[lane][1] <= {1'b0, line_low} + (LOW_W + 1)'(1);
        low_sum_s0[lane][2] <= {1'b0, line_low} + {1'b0, row_step};
        low_sum_s0[lane][3] <= {1'b0, line_low} + {1'b0, row_step} + (LOW_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_tag_s0 <= '0;
      sample_s0    <= '0;
    end else if (gather_skid_pop) begin
      pixel_tag_s0 <= skid_gather_tag;
      sample_s0    <= skid_gather_sample;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: lines touched by each pixel
  // ---------------------------------------------------------------------------
  // Refs are the lines of (x, y), (x + 1, y), (x, y + 1) and (x + 1, y + 1).
  // The lane zeroes a fraction at the texture edge, so a ref past the edge is
  // never valid, and two valid refs of one pixel never name the same line.
  logic                                                              pixel_valid_s1;
  slv_pixel_tag_t                                                    pixel_tag_s1;
  logic               [LANES_PER_EYE-1:0][REFS-1:0][LINE_ADDR_W-1:0] ref_line_s1;
  logic               [LANES_PER_EYE-1:0][REFS-1:0]                  ref_valid_s1;
  slv_fetch_payload_t [LANES_PER_EYE-1:0]                            payload_s1;

  assign load_s1 = !pixel_valid_s1 || take_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid_s1 <= 1'b0;
    end else if (load_s1) begin
      pixel_valid_s1 <= pixel_valid_s0;
    end
  end

  for (genvar lane = 0; lane < LANES_PER_EYE; lane++) begin : g_refs
    // The line address already holds the level, so the level field is not read
    /* verilator lint_off UNUSEDSIGNAL */
    slv_sample_t sample;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        cross_x;
    logic        cross_y;

    assign sample  = sample_s0[lane];
    assign cross_x = sample.hit && (sample.frac_x != '0) && (sample.x[2:0] == 3'd7);
    assign cross_y = sample.hit && (sample.frac_y != '0) && (sample.y[1:0] == 2'd3);

    always_ff @(posedge clk) begin
      if (advance_s0) begin
        ref_line_s1[lane][0] <= sample.line;
        for (int ref_index = 1; ref_index < REFS; ref_index++) begin
          ref_line_s1[lane][ref_index] <= {
            sample.line[LINE_ADDR_W-1:LOW_W] + HIGH_W'(low_sum_s0[lane][ref_index][LOW_W]),
            low_sum_s0[lane][ref_index][LOW_W-1:0]
          };
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_valid_s1[lane] <= '0;
        payload_s1[lane]   <= '0;
      end else if (advance_s0) begin
        ref_valid_s1[lane]      <= {cross_x && cross_y, cross_y, cross_x, sample.hit};
        payload_s1[lane].hit    <= sample.hit;
        payload_s1[lane].attr   <= sample.attr;
        payload_s1[lane].rank   <= sample.rank;
        payload_s1[lane].frac_x <= sample.frac_x;
        payload_s1[lane].frac_y <= sample.frac_y;
        payload_s1[lane].column <= sample.x[2:0];
        payload_s1[lane].row    <= sample.y[1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_tag_s1 <= '0;
    end else if (advance_s0) begin
      pixel_tag_s1 <= pixel_tag_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: merge into the quad's line list
  // ---------------------------------------------------------------------------
  logic                 [              2:0]                                         pixel_count_q;
  logic                                                                             quad_full;
  logic                                                                             restart;
  logic                 [              1:0]                                         pixel_index;
  slv_pixel_tag_t       [              3:0]                                         quad_tag_q;
  slv_fetch_lookups_t   [LANES_PER_EYE-1:0]                                         lookups_q;
  logic                 [LANES_PER_EYE-1:0][FETCH_ENTRY_LIMIT-1:0][LINE_ADDR_W-1:0] entry_line_q;
  logic                 [LANES_PER_EYE-1:0][FETCH_ENTRY_LIMIT-1:0][            3:0] entry_pixels_q;
  entry_count_t         [LANES_PER_EYE-1:0]                                         entries_q;
  slv_fetch_quad_lane_t [LANES_PER_EYE-1:0]                                         quad_q;

  assign quad_full   = (pixel_count_q == 3'd4);
  assign restart     = quad_full && issue_gather_accept;
  assign take_s1     = pixel_valid_s1 && (!quad_full || issue_gather_accept);
  assign pixel_index = restart ? 2'd0 : pixel_count_q[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_count_q <= '0;
    end else if (take_s1 || restart) begin
      pixel_count_q <= take_s1 ? 3'(pixel_index) + 3'd1 : 3'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_tag_q <= '0;
    end else if (take_s1) begin
      quad_tag_q[pixel_index] <= pixel_tag_s1;
    end
  end

  for (genvar lane = 0; lane < LANES_PER_EYE; lane++) begin : g_merge
    entry_count_t                                         base_entries;
    logic               [REFS-1:0][FETCH_ENTRY_LIMIT-1:0] ref_match;
    logic               [REFS-1:0]                        ref_matched;
    logic               [REFS-1:0]                        ref_new;
    logic               [REFS-1:0][    FETCH_ENTRY_W-1:0] ref_match_entry;
    entry_count_t       [REFS-1:0]                        ref_position;
    logic               [REFS-1:0][    FETCH_ENTRY_W-1:0] ref_entry;
    entry_count_t                                         new_entries;
    slv_fetch_lookups_t                                   lookups_next;
    logic               [REFS-1:0][                  1:0] texel_ref;

    assign base_entries = restart ? NO_ENTRIES : lookups_q[lane].entries;

    // Compare every ref with every listed line
    always_comb begin
      for (int ref_index = 0; ref_index < REFS; ref_index++) begin
        for (int entry = 0; entry < FETCH_ENTRY_LIMIT; entry++) begin
          ref_match[ref_index][entry] = ref_valid_s1[lane][ref_index] &&
                                        (entry_count_t'(entry) < base_entries) &&
                                        (lookups_q[lane].line[entry] == ref_line_s1[lane][ref_index]);
        end
        ref_matched[ref_index]     = (ref_match[ref_index] != '0);
        ref_new[ref_index]         = ref_valid_s1[lane][ref_index] && !ref_matched[ref_index];
        ref_match_entry[ref_index] = '0;
        for (int entry = 0; entry < FETCH_ENTRY_LIMIT; entry++) begin
          if (ref_match[ref_index][entry]) begin
            ref_match_entry[ref_index] = ref_match_entry[ref_index] | FETCH_ENTRY_W'(entry);
          end
        end
      end
    end

    // Append the new lines after the listed ones
    always_comb begin
      new_entries = base_entries;
      for (int ref_index = 0; ref_index < REFS; ref_index++) begin
        ref_position[ref_index] = new_entries;
        new_entries = new_entries + entry_count_t'(ref_new[ref_index]);
      end
      for (int ref_index = 0; ref_index < REFS; ref_index++) begin
        ref_entry[ref_index] = ref_matched[ref_index] ? ref_match_entry[ref_index]
                                                      : ref_position[ref_index][FETCH_ENTRY_W-1:0];
      end
    end

    always_comb begin
      lookups_next         = lookups_q[lane];
      lookups_next.entries = new_entries;
      for (int entry = 0; entry < FETCH_ENTRY_LIMIT; entry++) begin
        if (restart) begin
          lookups_next.pixels[entry] = '0;
        end
        for (int ref_index = 0; ref_index < REFS; ref_index++) begin
          if (ref_match[ref_index][entry]) begin
            lookups_next.pixels[entry][pixel_index] = 1'b1;
          end
          if (ref_new[ref_index] && (ref_position[ref_index] == entry_count_t'(entry))) begin
            lookups_next.line[entry]   = ref_line_s1[lane][ref_index];
            lookups_next.pixels[entry] = 4'(1) << pixel_index;
          end
        end
      end
    end

    // Texel order (x, y), (x + 1, y), (x, y + 1), (x + 1, y + 1)
    assign texel_ref[0] = 2'd0;
    assign texel_ref[1] = {1'b0, ref_valid_s1[lane][1]};
    assign texel_ref[2] = {ref_valid_s1[lane][2], 1'b0};
    assign texel_ref[3] = {ref_valid_s1[lane][2], ref_valid_s1[lane][1]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entries_q[lane]      <= '0;
        entry_pixels_q[lane] <= '0;
      end else if (take_s1) begin
        entries_q[lane]      <= lookups_next.entries;
        entry_pixels_q[lane] <= lookups_next.pixels;
      end else if (restart) begin
        entries_q[lane]      <= '0;
        entry_pixels_q[lane] <= '0;
      end
    end

    always_ff @(posedge clk) begin
      if (take_s1) begin
        entry_line_q[lane] <= lookups_next.line;
      end
    end

    assign lookups_q[lane].line    = entry_line_q[lane];
    assign lookups_q[lane].pixels  = entry_pixels_q[lane];
    assign lookups_q[lane].entries = entries_q[lane];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quad_q[lane] <= '0;
      end else if (take_s1) begin
        quad_q[lane].payload[pixel_index] <= payload_s1[lane];
        for (int texel = 0; texel < 4; texel++) begin
          quad_q[lane].texel_entry[pixel_index][texel] <= ref_entry[texel_ref[texel]];
        end
      end
    end
  end

  assign gather_issue_valid   = quad_full;
  assign gather_issue_tag     = quad_tag_q;
  assign gather_issue_lookups = lookups_q;
  assign gather_issue_quad    = quad_q;

endmodule
