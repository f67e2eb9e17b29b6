// =============================================================================
// slv_stream_flight.sv : row pair flight and skip slot of one stream
// =============================================================================

module slv_stream_flight
  import slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stream position
    input logic                    stream_flight_active,
    input logic                    stream_flight_cancel,
    input logic                    stream_flight_behind,
    input slv_slot_t               stream_flight_slot,
    input logic      [COORD_W-1:0] stream_flight_width,
    input logic      [COORD_W-1:0] stream_flight_last_col,

    // Pixels leaving the ray generator and the texel fetch head
    input logic           raygen_flight_valid,
    input slv_pixel_tag_t raygen_flight_tag,
    input logic           fetch_flight_pop,
    input slv_pixel_tag_t fetch_flight_tag,

    output slv_slot_t flight_raygen_skip_slot
);

  localparam int unsigned DISTANCE_W = COORD_W + 2;

  // ---------------------------------------------------------------------------
  // Sample
  // ---------------------------------------------------------------------------
  // One row pair at a time is followed from its first pixel at the ray
  // generator to the last pixel of its top row at the texel fetch head. Pixels
  // leave the head in issue order, so a later row pair at the head ends a
  // sample whose last pixel was dropped as late, with the flight so far.
  //
  // A row pair issued while the eye was in time and finished while it is
  // behind was caught by whatever put the eye behind, such as a memory stall.
  // Its flight lasts as long as that event and says nothing of the backlog
  // once it is over, so the flight in use is kept. Projecting it would skip
  // row pairs begun early, whose flights then report the early start and keep
  // the eye skipping long after the stall.
  logic                         sample_valid_q;
  logic                         sample_behind_q;
  logic                         sample_frame_q;
  logic        [   COORD_W-1:0] sample_row_q;
  logic        [   COORD_W-1:0] start_row_q;
  logic        [   COORD_W-1:0] start_col_q;
  logic signed [DISTANCE_W-1:0] flight_rows_q;
  logic signed [DISTANCE_W-1:0] flight_cols_q;
  logic                         sample_start;
  logic                         sample_end;
  logic                         sample_passed;
  logic                         sample_lost;
  logic                         sample_kept;
  logic                         behind_q;

  assign sample_start = !sample_valid_q && raygen_flight_valid && raygen_flight_tag.first_pass
      && (raygen_flight_tag.col == '0) && !raygen_flight_tag.row[0]
      && (raygen_flight_tag.frame == stream_flight_slot.frame)
      && stream_flight_active && !stream_flight_cancel;

  assign sample_end = sample_valid_q && fetch_flight_pop && fetch_flight_tag.last_pass
      && (fetch_flight_tag.frame == sample_frame_q) && (fetch_flight_tag.row == sample_row_q)
      && (fetch_flight_tag.col == stream_flight_last_col);

  assign sample_passed = sample_valid_q && fetch_flight_pop
      && (fetch_flight_tag.frame == sample_frame_q)
      && (fetch_flight_tag.row > (sample_row_q | COORD_W'(1)));

  assign sample_lost = sample_valid_q && fetch_flight_pop && (fetch_flight_tag.frame != sample_frame_q);

  assign sample_kept = (sample_end || sample_passed) && !stream_flight_cancel
      && (sample_behind_q || !behind_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q  <= 1'b0;
      sample_behind_q <= 1'b0;
    end else if (stream_flight_cancel || sample_end || sample_passed || sample_lost) begin
      sample_valid_q <= 1'b0;
    end else if (sample_start) begin
      sample_valid_q  <= 1'b1;
      sample_behind_q <= behind_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_start) begin
      sample_frame_q <= raygen_flight_tag.frame;
      sample_row_q   <= raygen_flight_tag.row;
      start_row_q    <= stream_flight_slot.row;
      start_col_q    <= stream_flight_slot.col;
    end
  end

  // Flight in rows and columns of the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_rows_q <= '0;
      flight_cols_q <= '0;
    end else if (sample_kept) begin
      flight_rows_q <= DISTANCE_W'(stream_flight_slot.row) - DISTANCE_W'(start_row_q);
      flight_cols_q <= DISTANCE_W'(stream_flight_slot.col) - DISTANCE_W'(start_col_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Skip slot
  // ---------------------------------------------------------------------------
  // A pair started now is expected to deliver the last pixel of its top row
  // one flight later, W - 1 slots after its first slot. While behind, the skip
  // slot is the next slot moved on by the flight less those W - 1 slots, so a
  // pair whose first slot comes before it would end its top row late. It is
  // never before the next slot, and it is the next slot otherwise.
  slv_slot_t                    sum_q;
  slv_slot_t                    slot_q;
  slv_slot_t                    skip_slot_q;
  logic signed [DISTANCE_W-1:0] width;
  logic signed [DISTANCE_W-1:0] sum_col;
  logic signed [DISTANCE_W-1:0] sum_row;
  logic                         sum_early;

  assign width   = DISTANCE_W'(stream_flight_width);
  assign sum_col = DISTANCE_W'(stream_flight_slot.col) + flight_cols_q + DISTANCE_W'(1);
  assign sum_row = DISTANCE_W'(stream_flight_slot.row) + flight_rows_q - DISTANCE_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q    <= '0;
      slot_q   <= '0;
      behind_q <= 1'b0;
    end else begin
      slot_q      <= stream_flight_slot;
      behind_q    <= stream_flight_behind && !stream_flight_cancel;
      sum_q.frame <= stream_flight_slot.frame;
      if (sum_col >= width) begin
        sum_q.row <= COORD_W'(sum_row + DISTANCE_W'(1));
        sum_q.col <= COORD_W'(sum_col - width);
      end else if (sum_col < 0) begin
        sum_q.row <= COORD_W'(sum_row - DISTANCE_W'(1));
        sum_q.col <= COORD_W'(sum_col + width);
      end else begin
        sum_q.row <= COORD_W'(sum_row);
        sum_q.col <= COORD_W'(sum_col);
      end
    end
  end

  assign sum_early = (sum_q.row < slot_q.row) || ((sum_q.row == slot_q.row) && (sum_q.col < slot_q.col));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_slot_q <= '0;
    end else if (behind_q && !sum_early) begin
      skip_slot_q <= sum_q;
    end else begin
      skip_slot_q <= slot_q;
    end
  end

  assign flight_raygen_skip_slot = skip_slot_q;

endmodule
