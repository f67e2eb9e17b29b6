// =============================================================================
// slv_grid_fetch.sv : distortion grid rows, a ring of three per eye
// =============================================================================

module slv_grid_fetch
  import slv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1920
) (
    input logic                       clk,
    input logic                       rst_n,
    input slv_global_cfg_t            cdc_grid_global,
    input logic                       frame_grid_frame_start,
    input logic            [EYES-1:0] eye_grid_slice_done,

    // Line reads
    output logic           grid_axi_req_valid,
    input  logic           axi_grid_req_ready,
    output slv_read_req_t  grid_axi_req,
    input  logic           axi_grid_beat_valid,
    input  slv_read_beat_t axi_grid_beat,

    // Rows of the current frame present in each eye's ring
    output logic [EYES-1:0][SLICE_W:0] grid_eye_rows_loaded,

    // Ray generator reads: grid rows k and k + 1 at one point, next cycle
    input  logic     [EYES-1:0]                   raygen_grid_read,
    input  logic     [EYES-1:0][     SLICE_W-1:0] raygen_grid_slice,
    input  logic     [EYES-1:0][GRID_POINT_W-1:0] raygen_grid_point,
    output slv_ray_t [EYES-1:0][             1:0] grid_raygen_corner,

    // Binner reads, same form
    input  logic     [EYES-1:0]                   binner_grid_read,
    input  logic     [EYES-1:0][     SLICE_W-1:0] binner_grid_slice,
    input  logic     [EYES-1:0][GRID_POINT_W-1:0] binner_grid_point,
    output slv_ray_t [EYES-1:0][             1:0] grid_binner_corner
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned GRID_POINTS_PER_BEAT = AXI_DATA_W / $bits(slv_ray_t);
  localparam int unsigned GRID_POINTS_PER_LINE = GRID_POINTS_PER_BEAT * BEATS_PER_LINE;
  localparam int unsigned GRID_READS = 8;
  localparam int unsigned POINTS_MAX = MAX_WIDTH / CELL_SIZE + 1;
  localparam int unsigned LINES_MAX = (POINTS_MAX + GRID_POINTS_PER_LINE - 1) / GRID_POINTS_PER_LINE;
  // Whole lines are read, so the ring keeps every beat of the last line too
  localparam int unsigned WORDS = LINES_MAX * BEATS_PER_LINE;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned LINE_W = (LINES_MAX > 1) ? $clog2(LINES_MAX) : 1;
  localparam int unsigned LINE_COUNT_W = $clog2(LINES_MAX + 1);
  localparam int unsigned ROW_W = SLICE_W + 1;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned POINT_BITS = $bits(slv_ray_t);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [1:0] slot_t;

  // Read in flight, beats return in issue order
  typedef struct packed {
    logic              epoch;
    logic              eye;
    slot_t             slot;
    logic [LINE_W-1:0] line;
    logic              row_last;
  } read_entry_t;

  // ---------------------------------------------------------------------------
  // Frame geometry, taken at frame start
  // ---------------------------------------------------------------------------
  logic                    epoch_q;
  logic [LINE_COUNT_W-1:0] row_lines_q;
  row_t                    rows_total_q;
  logic [     COORD_W-1:0] points_per_row;
  logic [     COORD_W-1:0] lines_per_row;

  assign points_per_row = (cdc_grid_global.width >> $clog2(CELL_SIZE)) + COORD_W'(1);
  assign lines_per_row = (points_per_row + COORD_W'(GRID_POINTS_PER_LINE - 1)) >> $clog2(
      GRID_POINTS_PER_LINE
  );

  // Reads in flight are retired at once, and the wide fetch state is loaded a
  // cycle later from a registered copy of the start, for timing.
  logic frame_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q <= 1'b0;
      epoch_q       <= 1'b0;
    end else begin
      frame_start_q <= frame_grid_frame_start;
      if (frame_grid_frame_start) begin
        epoch_q <= !epoch_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_lines_q  <= '0;
      rows_total_q <= '0;
    end else if (frame_start_q) begin
      row_lines_q  <= LINE_COUNT_W'(lines_per_row);
      rows_total_q <= row_t'(cdc_grid_global.height >> $clog2(CELL_SIZE)) + row_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Per-eye fetch state and ring tags
  // ---------------------------------------------------------------------------
  logic  [EYES-1:0][LINE_ADDR_W-1:0] line_address_q;
  logic  [EYES-1:0][     LINE_W-1:0] fetch_line_q;
  row_t  [EYES-1:0]                  fetch_row_q;
  slot_t [EYES-1:0]                  fetch_slot_q;
  row_t  [EYES-1:0]                  fetch_limit_q;
  row_t  [EYES-1:0]                  rows_loaded_q;
  row_t  [EYES-1:0][            2:0] slot_row_q;
  logic  [EYES-1:0][            2:0] slot_error_q;
  logic  [EYES-1:0]                  eye_wants;
  logic  [EYES-1:0]                  eye_grant;
  logic                              issue;
  logic                              last_eye_q;
  logic                              track_full;
  logic                              request_full;

  for (genvar eye = 0; eye < EYES; eye++) begin : g_want
    // A row may be fetched once the slice that used its slot is done
    assign eye_wants[eye] = (fetch_row_q[eye] < rows_total_q) &&
                            (fetch_row_q[eye] < fetch_limit_q[eye]);
  end

  // Alternate the eyes whenever both want a line
  always_comb begin
    eye_grant = '0;
    if (eye_wants[0] && (!eye_wants[1] || last_eye_q)) begin
      eye_grant[0] = 1'b1;
    end else if (eye_wants[1]) begin
      eye_grant[1] = 1'b1;
    end
  end

  // The grant is registered and the state moves only on an issue, so a line
  // goes out at most every other cycle and the choice is never stale.
  logic grant_valid_q;
  logic grant_eye_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_eye_q   <= 1'b0;
      last_eye_q    <= 1'b0;
    end else if (frame_grid_frame_start || frame_start_q || issue) begin
      grant_valid_q <= 1'b0;
      last_eye_q    <= issue ? grant_eye_q : last_eye_q;
    end else begin
      grant_valid_q <= |eye_grant;
      grant_eye_q   <= eye_grant[1];
    end
  end

  assign issue = grant_valid_q && !track_full && !request_full;

  for (genvar eye = 0; eye < EYES; eye++) begin : g_eye_state
    logic row_end;

    assign row_end = (LINE_COUNT_W'(fetch_line_q[eye]) + LINE_COUNT_W'(1)) == row_lines_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_address_q[eye] <= '0;
        fetch_line_q[eye] <= '0;
        fetch_row_q[eye] <= '0;
        fetch_slot_q[eye] <= '0;
      end else if (frame_start_q) begin
        line_address_q[eye] <= cdc_grid_global.grid_base[eye];
        fetch_line_q[eye] <= '0;
        fetch_row_q[eye] <= '0;
        fetch_slot_q[eye] <= '0;
      end else if (issue && (grant_eye_q == 1'(eye))) begin
        // Rows follow each other, so the lines of a grid are consecutive
        line_address_q[eye] <= line_address_q[eye] + LINE_ADDR_W'(1);
        if (row_end) begin
          fetch_line_q[eye] <= '0;
          fetch_row_q[eye]  <= fetch_row_q[eye] + row_t'(1);
          fetch_slot_q[eye] <= (fetch_slot_q[eye] == 2'd2) ? 2'd0 : fetch_slot_q[eye] + 2'd1;
        end else begin
          fetch_line_q[eye] <= fetch_line_q[eye] + LINE_W'(1);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_limit_q[eye] <= row_t'(3);
      end else if (frame_grid_frame_start) begin
        fetch_limit_q[eye] <= row_t'(3);
      end else if (eye_grid_slice_done[eye]) begin
        fetch_limit_q[eye] <= fetch_limit_q[eye] + row_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  read_entry_t issue_entry;
  logic        issue_eye;

  assign issue_eye = grant_eye_q;

  always_comb begin
    issue_entry = '0;
    issue_entry.epoch = epoch_q;
    issue_entry.eye = issue_eye;
    issue_entry.slot = fetch_slot_q[issue_eye];
    issue_entry.line = fetch_line_q[issue_eye];
    issue_entry.row_last = (LINE_COUNT_W'(fetch_line_q[issue_eye]) + LINE_COUNT_W'(1)) ==
                           row_lines_q;
  end

  // Two requests are buffered, so the issue decision never waits on ready
  logic request_empty;

  slv_fifo #(
      .WIDTH($bits(slv_read_req_t)),
      .DEPTH(2)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue),
      .push_data(line_address_q[issue_eye]),
      .pop      (axi_grid_req_ready && !request_empty),
      .pop_data (grid_axi_req),
      .full     (request_full),
      .empty    (request_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign grid_axi_req_valid = !request_empty;

  // ---------------------------------------------------------------------------
  // Reads in flight
  // ---------------------------------------------------------------------------
  read_entry_t              head_entry;
  logic        [BEAT_W-1:0] beat_q;
  logic                     beat_last;
  logic                     track_empty;
  logic                     beat_current;

  slv_fifo #(
      .WIDTH($bits(read_entry_t)),
      .DEPTH(GRID_READS)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue),
      .push_data(issue_entry),
      .pop      (axi_grid_beat_valid && beat_last),
      .pop_data (head_entry),
      .full     (track_full),
      .empty    (track_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign beat_last    = beat_q == BEAT_W'(BEATS_PER_LINE - 1);
  assign beat_current = axi_grid_beat_valid && !track_empty && (head_entry.epoch == epoch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (axi_grid_beat_valid) begin
      beat_q <= beat_q + BEAT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring bookkeeping
  // ---------------------------------------------------------------------------
  for (genvar eye = 0; eye < EYES; eye++) begin : g_ring_state
    logic row_complete;

    assign row_complete = beat_current && beat_last && head_entry.row_last &&
                          (head_entry.eye == 1'(eye));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_loaded_q[eye] <= '0;
      end else if (frame_grid_frame_start) begin
        rows_loaded_q[eye] <= '0;
      end else if (row_complete) begin
        rows_loaded_q[eye] <= rows_loaded_q[eye] + row_t'(1);
      end
    end

    for (genvar slot = 0; slot < 3; slot++) begin : g_slot
      logic slot_write;
      logic slot_issue;

      assign slot_write = beat_current && (head_entry.eye == 1'(eye)) &&
                          (head_entry.slot == 2'(slot));
      assign slot_issue = issue && (grant_eye_q == 1'(eye)) && (fetch_slot_q[eye] == 2'(slot)) &&
                          (fetch_line_q[eye] == '0);

      // Row tag set when its first line is requested
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_row_q[eye][slot] <= '1;
        end else if (frame_grid_frame_start) begin
          slot_row_q[eye][slot] <= '1;
        end else if (slot_issue) begin
          slot_row_q[eye][slot] <= fetch_row_q[eye];
        end
      end

      // Any errored beat zeroes the whole row
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_error_q[eye][slot] <= 1'b0;
        end else if (slot_issue) begin
          slot_error_q[eye][slot] <= 1'b0;
        end else if (slot_write && axi_grid_beat.error) begin
          slot_error_q[eye][slot] <= 1'b1;
        end
      end
    end

    assign grid_eye_rows_loaded[eye] = rows_loaded_q[eye];
  end

  // ---------------------------------------------------------------------------
  // Row storage, one copy for each reader
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] write_word;

  assign write_word = WORD_W'({head_entry.line, beat_q});

  for (genvar eye = 0; eye < EYES; eye++) begin : g_store
    slv_grid_ring #(
        .WORDS     (WORDS),
        .POINT_BITS(POINT_BITS)
    ) u_raygen_ring (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(beat_current && (head_entry.eye == 1'(eye))),
        .write_slot  (head_entry.slot),
        .write_word  (write_word),
        .write_data  (axi_grid_beat.data),
        .slot_row    (slot_row_q[eye]),
        .slot_error  (slot_error_q[eye]),
        .read_enable (raygen_grid_read[eye]),
        .read_row    (row_t'(raygen_grid_slice[eye])),
        .read_point  (raygen_grid_point[eye]),
        .read_corner (grid_raygen_corner[eye])
    );

    slv_grid_ring #(
        .WORDS     (WORDS),
        .POINT_BITS(POINT_BITS)
    ) u_binner_ring (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(beat_current && (head_entry.eye == 1'(eye))),
        .write_slot  (head_entry.slot),
        .write_word  (write_word),
        .write_data  (axi_grid_beat.data),
        .slot_row    (slot_row_q[eye]),
        .slot_error  (slot_error_q[eye]),
        .read_enable (binner_grid_read[eye]),
        .read_row    (row_t'(binner_grid_slice[eye])),
        .read_point  (binner_grid_point[eye]),
        .read_corner (grid_binner_corner[eye])
    );
  end

endmodule
