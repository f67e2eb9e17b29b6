// =============================================================================
// slv_raygen.sv : pixel rays by bilinear grid interpolation, quad traversal
// =============================================================================

module slv_raygen
  import slv_pkg::*;
  import slv_raygen_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) (
    input logic            clk,
    input logic            rst_n,
    input slv_global_cfg_t cdc_eye_global,
    input logic            frame_eye_frame_start,
    input logic            frame_eye_frame_parity,
    input logic            frame_eye_abandon,

    // Cell lists
    input  logic           [       1:0]              binner_raygen_bank_valid,
    input  logic           [       1:0][SLICE_W-1:0] binner_raygen_bank_slice,
    input  logic           [       1:0][   CELL_W:0] binner_raygen_bank_listed,
    output logic                                     raygen_binner_release,
    output logic                                     raygen_binner_release_bank,
    output logic                                     raygen_binner_read,
    output logic                                     raygen_binner_bank,
    output logic           [CELL_W-1:0]              raygen_binner_cell,
    input  slv_cell_list_t                           binner_raygen_cell_list,

    // Grid
    input  logic     [       SLICE_W:0] grid_raygen_rows_loaded,
    output logic                        raygen_grid_read,
    output logic     [     SLICE_W-1:0] raygen_grid_slice,
    output logic     [GRID_POINT_W-1:0] raygen_grid_point,
    input  slv_ray_t [             1:0] grid_raygen_corner,

    // Credits for the texel fetch skid buffer, pixels returned this cycle
    input logic [2:0] fetch_raygen_credit,

    // Next slot of the stream, and the slot that decides row pair skips
    input slv_slot_t out_raygen_slot,
    input slv_slot_t out_raygen_skip_slot,

    // Pixels to the lanes
    output logic                               raygen_lane_valid,
    output slv_pixel_tag_t                     raygen_lane_tag,
    output slv_ray_t                           raygen_lane_ray,
    output slv_lane_job_t  [LANES_PER_EYE-1:0] raygen_lane_job,

    // Progress
    output logic raygen_eye_slice_done,
    output logic raygen_eye_frame_done
);

  localparam int unsigned MARKER_LATENCY = 1 + INTERP_LATENCY + SLICE_DONE_DELAY;
  localparam logic [CREDIT_W-1:0] QUAD_CREDITS = CREDIT_W'(4);

  typedef struct packed {
    slv_pixel_tag_t                    tag;
    slv_lane_job_t [LANES_PER_EYE-1:0] job;
  } pixel_side_t;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  logic frame_active_q;
  logic abandon_q;
  logic epoch_q;
  logic marker;
  logic marker_frame_end;

  // Records and markers carry the epoch of their frame, so a frame start
  // needs no flush and a pass in progress still completes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (frame_eye_frame_start) begin
      epoch_q <= !epoch_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      abandon_q      <= 1'b0;
    end else if (frame_eye_frame_start) begin
      frame_active_q <= 1'b1;
      abandon_q      <= 1'b0;
    end else begin
      if (marker && marker_frame_end) begin
        frame_active_q <= 1'b0;
      end
      if (frame_eye_abandon && frame_active_q) begin
        abandon_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell records
  // ---------------------------------------------------------------------------
  logic                                record_push;
  raygen_record_t                      record_in;
  logic           [RECORD_COUNT_W-1:0] record_count_q;

  slv_raygen_walk u_walk (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .frame_width               (cdc_eye_global.width),
      .frame_height              (cdc_eye_global.height),
      .frame_start               (frame_eye_frame_start),
      .frame_parity              (frame_eye_frame_parity),
      .stop                      (abandon_q),
      .epoch                     (epoch_q),
      .binner_raygen_bank_valid  (binner_raygen_bank_valid),
      .binner_raygen_bank_slice  (binner_raygen_bank_slice),
      .binner_raygen_bank_listed (binner_raygen_bank_listed),
      .raygen_binner_release     (raygen_binner_release),
      .raygen_binner_release_bank(raygen_binner_release_bank),
      .raygen_binner_read        (raygen_binner_read),
      .raygen_binner_bank        (raygen_binner_bank),
      .raygen_binner_cell        (raygen_binner_cell),
      .binner_raygen_cell_list   (binner_raygen_cell_list),
      .grid_raygen_rows_loaded   (grid_raygen_rows_loaded),
      .raygen_grid_read          (raygen_grid_read),
      .raygen_grid_slice         (raygen_grid_slice),
      .raygen_grid_point         (raygen_grid_point),
      .grid_raygen_corner        (grid_raygen_corner),
      .out_raygen_skip_slot      (out_raygen_skip_slot),
      .record_count              (record_count_q),
      .record_push               (record_push),
      .record                    (record_in)
  );

  // ---------------------------------------------------------------------------
  // Record queue, emptied at frame start and on abandon
  // ---------------------------------------------------------------------------
  localparam int unsigned RECORD_PTR_W = $clog2(RECORD_DEPTH);

  raygen_record_t [RECORD_DEPTH-1:0] record_q;
  logic           [RECORD_PTR_W-1:0] record_wr_q;
  logic           [RECORD_PTR_W-1:0] record_rd_q;
  raygen_record_t                    head;
  logic                              head_valid;
  logic                              record_pop;
  logic                              record_flush;

  assign head       = record_q[record_rd_q];
  assign head_valid = record_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_wr_q    <= '0;
      record_rd_q    <= '0;
      record_count_q <= '0;
    end else if (record_flush) begin
      record_wr_q    <= '0;
      record_rd_q    <= '0;
      record_count_q <= '0;
    end else begin
      if (record_push) begin
        record_wr_q <= record_wr_q + RECORD_PTR_W'(1);
      end
      if (record_pop) begin
        record_rd_q <= record_rd_q + RECORD_PTR_W'(1);
      end
      if (record_push != record_pop) begin
        record_count_q <= record_push ? record_count_q + RECORD_COUNT_W'(1) :
                                        record_count_q - RECORD_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_push) begin
      record_q[record_wr_q] <= record_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Late records and skipped row pairs
  // ---------------------------------------------------------------------------
  // Each stored record is compared with the stream's next slot and with the
  // skip slot, and the flags are trusted from the cycle after the record was
  // written.
  slv_slot_t                    slot_q;
  slv_slot_t                    skip_slot_q;
  logic      [RECORD_DEPTH-1:0] record_late_q;
  logic      [RECORD_DEPTH-1:0] record_skip_q;
  logic      [RECORD_DEPTH-1:0] record_checked_q;

  function automatic logic slot_after(input slv_slot_t slot, input logic parity,
                                      input logic [COORD_W-1:0] row, input logic [COORD_W-1:0] col);
    return (slot.frame == parity) && ((slot.row > row) || ((slot.row == row) && (slot.col > col)));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q      <= '0;
      skip_slot_q <= '0;
    end else begin
      slot_q      <= out_raygen_slot;
      skip_slot_q <= out_raygen_skip_slot;
    end
  end

  for (genvar entry = 0; entry < RECORD_DEPTH; entry++) begin : g_record_late
    logic [COORD_W-1:0] first_row;
    logic [COORD_W-1:0] last_row;
    logic [COORD_W-1:0] last_col;

    assign first_row = COORD_W'({record_q[entry].slice, record_q[entry].pair, 1'b0});
    assign last_row  = COORD_W'({record_q[entry].slice, record_q[entry].pair, 1'b1});
    assign last_col  = COORD_W'({record_q[entry].column, {LOCAL_W{1'b1}}});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_late_q[entry]    <= 1'b0;
        record_skip_q[entry]    <= 1'b0;
        record_checked_q[entry] <= 1'b0;
      end else begin
        record_late_q[entry]    <= slot_after(slot_q, record_q[entry].parity, last_row, last_col);
        record_skip_q[entry]    <= slot_after(skip_slot_q, record_q[entry].parity, first_row, '0);
        record_checked_q[entry] <= !(record_push && (record_wr_q == RECORD_PTR_W'(entry)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel issue, one quad pass at a time
  // ---------------------------------------------------------------------------
  logic [         1:0] position_q;
  logic                pass_q;
  logic [  QUAD_W-1:0] quad_q;
  logic [CREDIT_W-1:0] credit_q;
  logic                quad_start;
  logic                issue;
  logic                pass_end;
  logic                last_pass;
  logic                record_end;
  logic                abandon_marker;
  logic                stale;
  logic                stale_drop;
  logic                record_begin;
  logic                late_drop;
  logic                head_first;
  logic                pair_skip;
  logic                pair_skip_q;

  assign quad_start = position_q == 2'd0;
  assign last_pass = pass_q == head.list.two_pass;
  assign stale = head.epoch != epoch_q;
  assign stale_drop = head_valid && stale && quad_start;

  // A record not yet begun whose every slot has passed issues nothing. The
  // skip slot is checked again at a row pair's first cell, because the walk
  // decided the pair up to RECORD_DEPTH cells earlier, and a pair skipped
  // there drops all of its cells. A record begins only once its flags are
  // trusted, or a cell of a skipped pair would issue and leave a gap ahead
  // of the stream.
  assign record_begin = quad_start && !pass_q && (quad_q == '0);
  assign head_first = head.column == '0;
  assign pair_skip = head_first ? record_skip_q[record_rd_q] : pair_skip_q;
  assign late_drop  = head_valid && head.has_cell && !stale && !abandon_q && record_begin &&
                      record_checked_q[record_rd_q] && (record_late_q[record_rd_q] || pair_skip);

  assign issue      = head_valid && head.has_cell && !(quad_start && (abandon_q || stale)) &&
                      !late_drop && !(record_begin && !record_checked_q[record_rd_q]) &&
                      (!quad_start || (credit_q >= QUAD_CREDITS));
  assign pass_end = issue && (position_q == 2'd3);
  assign record_end = pass_end && last_pass && (quad_q == QUAD_W'(QUADS_PER_CELL - 1));

  // The abandon marker waits for the pass in progress to finish
  assign abandon_marker = abandon_q && frame_active_q && quad_start;

  assign record_pop = (head_valid && !head.has_cell && !abandon_q) || record_end || stale_drop ||
                      late_drop;
  assign record_flush = abandon_marker;

  assign marker = abandon_marker || (!abandon_q && !stale && record_pop && head.slice_end);
  assign marker_frame_end = abandon_marker || head.frame_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      pass_q     <= 1'b0;
      quad_q     <= '0;
    end else if (stale_drop || record_flush) begin
      pass_q <= 1'b0;
      quad_q <= '0;
    end else if (issue) begin
      position_q <= position_q + 2'd1;
      if (pass_end) begin
        pass_q <= !last_pass;
        if (last_pass) begin
          quad_q <= quad_q + QUAD_W'(1);
        end
      end
    end
  end

  // Decided at the pair's first cell, in the cycle it issues or drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_skip_q <= 1'b0;
    end else if (head_valid && head.has_cell && record_begin && (head.column == '0)) begin
      pair_skip_q <= late_drop && pair_skip;
    end
  end

  // Four credits are taken at the first pixel of each quad pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(SKID_PIXELS);
    end else begin
      credit_q <= credit_q + CREDIT_W'(fetch_raygen_credit) -
                  ((issue && quad_start) ? QUAD_CREDITS : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  logic                      valid_s0;
  logic        [LOCAL_W-1:0] x_s0;
  logic        [LOCAL_W-1:0] y_s0;
  slv_ray_t    [        3:0] corner_s0;
  pixel_side_t               side_s0;
  pixel_side_t               side_issue;
  logic        [LOCAL_W-1:0] x_issue;
  logic        [LOCAL_W-1:0] y_issue;

  assign x_issue = {quad_q, position_q[0]};
  assign y_issue = {head.pair, position_q[1]};

  always_comb begin
    side_issue                = '0;
    side_issue.tag.frame      = head.parity;
    side_issue.tag.row        = COORD_W'({head.slice, y_issue});
    side_issue.tag.col        = COORD_W'({head.column, x_issue});
    side_issue.tag.quad_pos   = slv_quad_pos_e'(position_q);
    side_issue.tag.first_pass = !pass_q;
    side_issue.tag.last_pass  = last_pass;
    side_issue.tag.bank       = head.slice[0];
    for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
      side_issue.job[lane] = head.list.job[pass_q][lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      x_s0      <= x_issue;
      y_s0      <= y_issue;
      corner_s0 <= head.corner;
      side_s0   <= side_issue;
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation, with tag and jobs alongside
  // ---------------------------------------------------------------------------
  pixel_side_t side_out;

  slv_raygen_interp u_interp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s0),
      .in_x     (x_s0),
      .in_y     (y_s0),
      .in_corner(corner_s0),
      .out_ray  (raygen_lane_ray)
  );

  slv_delay #(
      .WIDTH  ($bits(pixel_side_t)),
      .LATENCY(INTERP_LATENCY)
  ) u_side_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s0),
      .in_data  (side_s0),
      .out_valid(raygen_lane_valid),
      .out_data (side_out)
  );

  assign raygen_lane_tag = side_out.tag;
  assign raygen_lane_job = side_out.job;

  // ---------------------------------------------------------------------------
  // Slice and frame done, after the slice's last pixel has reached the lanes
  // ---------------------------------------------------------------------------
  // Markers of a frame left behind by a new frame start are dropped
  logic marker_valid_out;
  logic marker_frame_end_out;
  logic marker_epoch_out;

  slv_delay #(
      .WIDTH  (2),
      .LATENCY(MARKER_LATENCY)
  ) u_marker_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (marker),
      .in_data  ({marker_frame_end, epoch_q}),
      .out_valid(marker_valid_out),
      .out_data ({marker_frame_end_out, marker_epoch_out})
  );

  assign raygen_eye_slice_done = marker_valid_out && (marker_epoch_out == epoch_q);
  assign raygen_eye_frame_done = raygen_eye_slice_done && marker_frame_end_out;

endmodule
