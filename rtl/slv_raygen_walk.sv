// =============================================================================
// slv_raygen_walk.sv : cell records in traversal order
// =============================================================================

module slv_raygen_walk
  import slv_pkg::*;
  import slv_raygen_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [COORD_W-1:0] frame_width,
    input logic [COORD_W-1:0] frame_height,
    input logic               frame_start,
    input logic               frame_parity,
    input logic               stop,
    input logic               epoch,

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

    // Stream position for the row pair skip
    input slv_slot_t out_raygen_skip_slot,

    // Records to the issue stage
    input  logic           [RECORD_COUNT_W-1:0] record_count,
    output logic                                record_push,
    output raygen_record_t                      record
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SLICE,
    WALK_PAIR,
    WALK_CELLS,
    WALK_END
  } walk_state_e;

  typedef enum logic [1:0] {
    READ_NONE,
    READ_FIRST_POINT,
    READ_CELL,
    READ_END
  } read_kind_e;

  walk_state_e               state_q;
  logic        [SLICE_W-1:0] slice_q;
  logic        [ PAIR_W-1:0] pair_q;
  logic        [ CELL_W-1:0] cell_q;
  logic        [SLICE_W-1:0] last_slice_q;
  logic        [ CELL_W-1:0] last_cell_q;
  logic                      parity_q;
  slv_slot_t                 slot_q;
  logic                      bank;
  logic                      pair_last;
  logic                      cell_last;
  logic                      slice_last;
  logic                      room;
  logic                      slice_ready;
  logic                      cell_listed;
  logic                      pair_passed;
  logic        [COORD_W-1:0] pair_row;

  // Read issued last cycle, data arrives now
  read_kind_e                read_kind_q;
  logic                      read_has_cell_q;
  logic                      read_epoch_q;
  logic                      read_slice_end_q;
  logic                      read_frame_end_q;
  logic        [SLICE_W-1:0] read_slice_q;
  logic        [ PAIR_W-1:0] read_pair_q;
  logic        [ CELL_W-1:0] read_column_q;
  slv_ray_t    [        1:0] held_point_q;

  assign bank = slice_q[0];
  assign pair_last = pair_q == PAIR_W'(PAIRS_PER_SLICE - 1);
  assign cell_last = cell_q == last_cell_q;
  assign slice_last = slice_q == last_slice_q;
  assign pair_row = COORD_W'({slice_q, pair_q, 1'b0});

  // A record in flight also needs a place in the queue
  assign room = (record_count + RECORD_COUNT_W'(read_kind_q == READ_CELL || read_kind_q == READ_END))
                < RECORD_COUNT_W'(RECORD_DEPTH);

  assign slice_ready = binner_raygen_bank_valid[bank] &&
                       (binner_raygen_bank_slice[bank] == slice_q) &&
                       (grid_raygen_rows_loaded > {1'b0, slice_q} + (SLICE_W + 1)'(1));

  assign cell_listed = binner_raygen_bank_listed[bank] > {1'b0, cell_q};

  // The pair's first slot comes before the skip slot
  assign pair_passed = (slot_q.frame == parity_q) &&
                       ((slot_q.row > pair_row) ||
                        ((slot_q.row == pair_row) && (slot_q.col != '0)));

  // ---------------------------------------------------------------------------
  // Traversal state
  // ---------------------------------------------------------------------------
  logic read_first;
  logic read_cell;
  logic read_end;

  assign read_first = (state_q == WALK_PAIR) && !stop && !pair_passed;
  assign read_cell  = (state_q == WALK_CELLS) && !stop && room && cell_listed;
  assign read_end   = (state_q == WALK_END) && !stop && room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= out_raygen_skip_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_slice_q <= '0;
      last_cell_q  <= '0;
      parity_q     <= 1'b0;
    end else if (frame_start) begin
      last_slice_q <= SLICE_W'((frame_height >> $clog2(SLICE_ROWS)) - COORD_W'(1));
      last_cell_q  <= CELL_W'((frame_width >> $clog2(CELL_SIZE)) - COORD_W'(1));
      parity_q     <= frame_parity;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      slice_q <= '0;
      pair_q  <= '0;
      cell_q  <= '0;
    end else if (frame_start) begin
      state_q <= WALK_SLICE;
      slice_q <= '0;
      pair_q  <= '0;
      cell_q  <= '0;
    end else if (stop) begin
      state_q <= WALK_IDLE;
    end else begin
      unique case (state_q)
        WALK_IDLE: ;
        WALK_SLICE: begin
          if (slice_ready) begin
            state_q <= WALK_PAIR;
            pair_q  <= '0;
          end
        end
        WALK_PAIR: begin
          cell_q <= '0;
          if (!pair_passed) begin
            state_q <= WALK_CELLS;
          end else if (pair_last) begin
            state_q <= WALK_END;
          end else begin
            pair_q <= pair_q + PAIR_W'(1);
          end
        end
        WALK_CELLS: begin
          if (read_cell) begin
            cell_q <= cell_q + CELL_W'(1);
            if (cell_last) begin
              if (!pair_last) begin
                state_q <= WALK_PAIR;
                pair_q  <= pair_q + PAIR_W'(1);
              end else if (!slice_last) begin
                state_q <= WALK_SLICE;
                slice_q <= slice_q + SLICE_W'(1);
              end else begin
                state_q <= WALK_IDLE;
              end
            end
          end
        end
        WALK_END: begin
          if (read_end) begin
            if (!slice_last) begin
              state_q <= WALK_SLICE;
              slice_q <= slice_q + SLICE_W'(1);
            end else begin
              state_q <= WALK_IDLE;
            end
          end
        end
        default:   state_q <= WALK_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Grid and cell list reads
  // ---------------------------------------------------------------------------
  assign raygen_grid_read   = read_first || read_cell;
  assign raygen_grid_slice  = slice_q;
  assign raygen_grid_point  = read_first ? '0 : GRID_POINT_W'(cell_q) + GRID_POINT_W'(1);
  assign raygen_binner_read = read_cell;
  assign raygen_binner_bank = bank;
  assign raygen_binner_cell = cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kind_q <= READ_NONE;
    end else if (frame_start || stop) begin
      read_kind_q <= READ_NONE;
    end else if (read_first) begin
      read_kind_q <= READ_FIRST_POINT;
    end else if (read_cell) begin
      read_kind_q <= READ_CELL;
    end else if (read_end) begin
      read_kind_q <= READ_END;
    end else begin
      read_kind_q <= READ_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_has_cell_q  <= 1'b0;
      read_epoch_q     <= 1'b0;
      read_slice_end_q <= 1'b0;
      read_frame_end_q <= 1'b0;
    end else if (read_cell || read_end) begin
      read_has_cell_q  <= read_cell;
      read_epoch_q     <= epoch;
      read_slice_end_q <= read_end || (pair_last && cell_last);
      read_frame_end_q <= slice_last && (read_end || (pair_last && cell_last));
    end
  end

  always_ff @(posedge clk) begin
    if (read_cell || read_end) begin
      read_slice_q  <= slice_q;
      read_pair_q   <= pair_q;
      read_column_q <= cell_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_kind_q == READ_FIRST_POINT || read_kind_q == READ_CELL) begin
      held_point_q <= grid_raygen_corner;
    end
  end

  always_comb begin
    record.epoch     = read_epoch_q;
    record.parity    = parity_q;
    record.has_cell  = read_has_cell_q;
    record.slice_end = read_slice_end_q;
    record.frame_end = read_frame_end_q;
    record.slice     = read_slice_q;
    record.pair      = read_pair_q;
    record.column    = read_column_q;
    record.corner[0] = held_point_q[0];
    record.corner[1] = grid_raygen_corner[0];
    record.corner[2] = held_point_q[1];
    record.corner[3] = grid_raygen_corner[1];
    record.list      = binner_raygen_cell_list;
  end

  assign record_push = (read_kind_q == READ_CELL) || (read_kind_q == READ_END);

  // ---------------------------------------------------------------------------
  // Release the cell lists once the slice's last list is read
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raygen_binner_release      <= 1'b0;
      raygen_binner_release_bank <= 1'b0;
    end else begin
      raygen_binner_release      <= !frame_start && !stop &&
                                    ((read_cell && cell_last && pair_last) || read_end);
      raygen_binner_release_bank <= bank;
    end
  end

endmodule
