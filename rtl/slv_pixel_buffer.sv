// =============================================================================
// slv_pixel_buffer.sv : three-row pixel buffer with per-row arrival tracking
// =============================================================================

module slv_pixel_buffer
  import slv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    // Accepted pixels
    input logic                    out_buffer_write,
    input slv_slot_t               out_buffer_write_slot,
    input logic      [PIXEL_W-1:0] out_buffer_write_pixel,

    // Row tracking
    input logic out_buffer_clear,
    input logic out_buffer_restart,
    input logic out_buffer_restart_frame,

    // Presence of one slot, from registered state
    input  slv_slot_t out_buffer_lookup_slot,
    output logic      buffer_out_present,
    output logic      buffer_out_restart_present,

    // Read, data one cycle later
    input  logic                  out_buffer_read,
    input  logic [ROW_SLOT_W-1:0] out_buffer_read_row_slot,
    input  logic [   COORD_W-1:0] out_buffer_read_col,
    output logic [   PIXEL_W-1:0] buffer_out_pixel
);

  localparam int unsigned DEPTH = PIXEL_BUFFER_ROWS * MAX_WIDTH;
  localparam int unsigned BUFFER_ADDR_W = $clog2(DEPTH);
  localparam int unsigned SUM_W = (BUFFER_ADDR_W > COORD_W) ? BUFFER_ADDR_W : COORD_W;
  localparam int unsigned TRACKED_ROWS = 4;
  localparam int unsigned TRACK_W = 2;
  localparam int unsigned EARLY_ROWS = PIXEL_BUFFER_ROWS;

  // Rows in flight span the stream's row and the three below it, so four
  // trackers indexed by the low row bits never collide.
  typedef struct packed {
    logic               valid;
    logic               frame;
    logic [COORD_W-1:0] row;
    logic [COORD_W-1:0] first;
    logic [COORD_W-1:0] frontier;
  } row_track_t;

  function automatic logic [BUFFER_ADDR_W-1:0] address(input logic [ROW_SLOT_W-1:0] slot,
                                                       input logic [COORD_W-1:0] col);
    logic [BUFFER_ADDR_W-1:0] base;
    unique case (slot)
      2'd0: base = '0;
      2'd1: base = BUFFER_ADDR_W'(MAX_WIDTH);
      default: base = BUFFER_ADDR_W'(2 * MAX_WIDTH);
    endcase
    return BUFFER_ADDR_W'(SUM_W'(base) + SUM_W'(col));
  endfunction

  // ---------------------------------------------------------------------------
  // Row trackers
  // ---------------------------------------------------------------------------
  row_track_t [TRACKED_ROWS-1:0] track;
  logic       [     TRACK_W-1:0] write_track;
  logic       [     TRACK_W-1:0] lookup_track;
  logic                          write_continues;

  assign write_track = out_buffer_write_slot.row[TRACK_W-1:0];
  assign lookup_track = out_buffer_lookup_slot.row[TRACK_W-1:0];

  assign write_continues = track[write_track].valid
      && (track[write_track].frame == out_buffer_write_slot.frame)
      && (track[write_track].row == out_buffer_write_slot.row)
      && (track[write_track].frontier == out_buffer_write_slot.col);

  // A restart keeps only the early rows of the new frame. Each tracker holds
  // the run of adjacent columns that the row's latest writes filled, from its
  // first to its newest column. A write that does not extend the run starts
  // a new one, because the columns it jumped over still hold an older row.
  // Such a jump follows pixels that were dropped or never issued, and a row
  // may also start in mid-row, when its first pixels came after their slots
  // or the producer resumed after a restart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track <= '0;
    end else if (out_buffer_clear) begin
      track <= '0;
    end else begin
      for (int index = 0; index < TRACKED_ROWS; index++) begin
        if (out_buffer_write && (write_track == TRACK_W'(index))) begin
          track[index] <= '{
              valid: 1'b1,
              frame: out_buffer_write_slot.frame,
              row: out_buffer_write_slot.row,
              first: write_continues ? track[index].first : out_buffer_write_slot.col,
              frontier: out_buffer_write_slot.col + COORD_W'(1)
          };
        end else if (out_buffer_restart
                     && ((track[index].frame != out_buffer_restart_frame)
                         || (track[index].row >= COORD_W'(EARLY_ROWS)))) begin
          track[index].valid <= 1'b0;
        end
      end
    end
  end

  function automatic logic slot_present(input row_track_t entry, input slv_slot_t slot);
    return entry.valid && (entry.frame == slot.frame) && (entry.row == slot.row)
        && (entry.first <= slot.col) && (entry.frontier > slot.col);
  endfunction

  assign buffer_out_present = slot_present(track[lookup_track], out_buffer_lookup_slot);

  // Slot (1, 0) of the frame that a restart begins
  assign buffer_out_restart_present = slot_present(
      track[0], '{frame: out_buffer_restart_frame, row: '0, col: COORD_W'(1)}
  );

  // ---------------------------------------------------------------------------
  // Pixel RAM
  // ---------------------------------------------------------------------------
  logic [   ROW_SLOT_W-1:0] write_row_slot;
  logic [BUFFER_ADDR_W-1:0] write_address;
  logic [BUFFER_ADDR_W-1:0] read_address;

  // Row modulo 3, from the sum of its base-4 digits
  always_comb begin
    logic [4:0] digit_sum;
    logic [2:0] folded;
    digit_sum = '0;
    for (int digit = 0; digit < COORD_W / 2; digit++) begin
      digit_sum = digit_sum + 5'(out_buffer_write_slot.row[2*digit+:2]);
    end
    folded = 3'(digit_sum[1:0]) + 3'(digit_sum[3:2]) + 3'(digit_sum[4]);
    unique case (folded)
      3'd0, 3'd3, 3'd6: write_row_slot = 2'd0;
      3'd1, 3'd4, 3'd7: write_row_slot = 2'd1;
      default: write_row_slot = 2'd2;
    endcase
  end

  assign write_address = address(write_row_slot, out_buffer_write_slot.col);
  assign read_address  = address(out_buffer_read_row_slot, out_buffer_read_col);

  slv_ram_1r1w #(
      .WIDTH(PIXEL_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (out_buffer_write),
      .wr_addr(write_address),
      .wr_data(out_buffer_write_pixel),
      .rd_en  (out_buffer_read),
      .rd_addr(read_address),
      .rd_data(buffer_out_pixel)
  );

endmodule
