// =============================================================================
// slv_fetch_fill.sv : miss requests and in-order fill tracking
// =============================================================================

module slv_fetch_fill
  import slv_pkg::*;
#(
    parameter int unsigned SLICE_LINES = 64
) (
    input logic clk,
    input logic rst_n,

    // Misses from the tag pipeline
    input logic                    tag_fill_alloc,
    input logic [ LINE_ADDR_W-1:0] tag_fill_line,
    input logic [FETCH_SLOT_W-1:0] tag_fill_slot,

    // Line reads
    output logic           fetch_axi_req_valid,
    input  logic           axi_fetch_req_ready,
    output slv_read_req_t  fetch_axi_req,
    input  logic           axi_fetch_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slv_read_beat_t axi_fetch_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bank writes, one tile row per beat
    output logic                    fill_slice_write,
    output logic [FETCH_SLOT_W-1:0] fill_slice_slot,
    output logic [             1:0] fill_slice_row,
    output logic [  AXI_DATA_W-1:0] fill_slice_data,

    // Release at the last beat
    output logic                    fill_tag_release,
    output logic [FETCH_SLOT_W-1:0] fill_tag_release_slot,
    output logic                    fill_tag_release_error
);

  localparam int unsigned COUNT_W = $clog2(SLICE_LINES + 1);

  // Both queues hold one entry per line in flight, so neither can overflow.
  // Their status outputs are read by the bound checker alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   request_full;
  logic [    COUNT_W-1:0] request_count;
  logic                   order_full;
  logic                   order_empty;
  logic [    COUNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  logic                   request_empty;
  logic [LINE_ADDR_W-1:0] request_line;
  logic                   request_pop;

  assign request_pop = !request_empty && axi_fetch_req_ready;

  slv_fifo #(
      .WIDTH(LINE_ADDR_W),
      .DEPTH(SLICE_LINES)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tag_fill_alloc),
      .push_data(tag_fill_line),
      .pop      (request_pop),
      .pop_data (request_line),
      .full     (request_full),
      .empty    (request_empty),
      .count    (request_count)
  );

  assign fetch_axi_req_valid = !request_empty;
  assign fetch_axi_req.line  = request_line;

  // ---------------------------------------------------------------------------
  // Fill order
  // ---------------------------------------------------------------------------
  logic [FETCH_SLOT_W-1:0] order_slot;
  logic [             1:0] beat_q;
  logic                    error_q;
  logic                    last_beat;
  logic                    beat_error;

  assign last_beat  = axi_fetch_beat_valid && (beat_q == 2'(BEATS_PER_LINE - 1));
  assign beat_error = error_q || axi_fetch_beat.error;

  slv_fifo #(
      .WIDTH(FETCH_SLOT_W),
      .DEPTH(SLICE_LINES)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tag_fill_alloc),
      .push_data(tag_fill_slot),
      .pop      (last_beat),
      .pop_data (order_slot),
      .full     (order_full),
      .empty    (order_empty),
      .count    (order_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      error_q <= 1'b0;
    end else if (axi_fetch_beat_valid) begin
      beat_q  <= beat_q + 2'd1;
      error_q <= !last_beat && beat_error;
    end
  end

  // An errored beat writes zeros, and the release marks the whole line zero
  assign fill_slice_write       = axi_fetch_beat_valid;
  assign fill_slice_slot        = order_slot;
  assign fill_slice_row         = beat_q;
  assign fill_slice_data        = axi_fetch_beat.error ? '0 : axi_fetch_beat.data;

  assign fill_tag_release       = last_beat;
  assign fill_tag_release_slot  = order_slot;
  assign fill_tag_release_error = beat_error;

endmodule
