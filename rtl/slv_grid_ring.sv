// =============================================================================
// slv_grid_ring.sv : three grid rows of one eye for one reader
// =============================================================================

module slv_grid_ring
  import slv_pkg::*;
#(
    parameter int unsigned WORDS      = 16,
    parameter int unsigned POINT_BITS = 64,
    parameter int unsigned WORD_W     = $clog2(WORDS),
    parameter int unsigned ROW_W      = SLICE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Beats of a row
    input logic                  write_enable,
    input logic [           1:0] write_slot,
    input logic [    WORD_W-1:0] write_word,
    input logic [AXI_DATA_W-1:0] write_data,

    // Row held by each slot, and whether a read of it failed
    input logic [2:0][ROW_W-1:0] slot_row,
    input logic [2:0]            slot_error,

    // Rows k and k + 1 at one point, next cycle
    input  logic                        read_enable,
    input  logic     [       ROW_W-1:0] read_row,
    input  logic     [GRID_POINT_W-1:0] read_point,
    output slv_ray_t [             1:0] read_corner
);

  localparam int unsigned POINTS_PER_WORD = AXI_DATA_W / POINT_BITS;
  localparam int unsigned POINT_LANE_W = $clog2(POINTS_PER_WORD);

  logic [             2:0][AXI_DATA_W-1:0] slot_data;
  logic [             1:0][           2:0] select;
  logic [             1:0][           2:0] select_q;
  logic [POINT_LANE_W-1:0]                 lane_q;

  // ---------------------------------------------------------------------------
  // Slot RAMs
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < 3; slot++) begin : g_slot
    slv_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(WORDS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write_enable && (write_slot == 2'(slot))),
        .wr_addr(write_word),
        .wr_data(write_data),
        .rd_en  (read_enable),
        .rd_addr(WORD_W'(read_point >> POINT_LANE_W)),
        .rd_data(slot_data[slot])
    );

    // Row k in [0], row k + 1 in [1], an errored row reads as zero
    assign select[0][slot] = (slot_row[slot] == read_row) && !slot_error[slot];
    assign select[1][slot] = (slot_row[slot] == read_row + ROW_W'(1)) && !slot_error[slot];
  end

  // ---------------------------------------------------------------------------
  // Read selection
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      lane_q   <= '0;
    end else if (read_enable) begin
      select_q <= select;
      lane_q   <= POINT_LANE_W'(read_point);
    end
  end

  always_comb begin
    read_corner = '0;
    for (int row = 0; row < 2; row++) begin
      for (int slot = 0; slot < 3; slot++) begin
        if (select_q[row][slot]) begin
          read_corner[row].x = slot_data[slot][lane_q*POINT_BITS+:32];
          read_corner[row].y = slot_data[slot][lane_q*POINT_BITS+32+:32];
        end
      end
    end
  end

endmodule
