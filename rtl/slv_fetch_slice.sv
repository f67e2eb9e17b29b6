// =============================================================================
// slv_fetch_slice.sv : four texel banks of one cache slice
// =============================================================================

module slv_fetch_slice
  import slv_pkg::*;
#(
    parameter int unsigned SLICE_LINES = 64
) (
    input logic clk,
    input logic rst_n,

    // Fill beats
    input logic                    fill_slice_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FETCH_SLOT_W-1:0] fill_slice_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             1:0] fill_slice_row,
    input logic [  AXI_DATA_W-1:0] fill_slice_data,

    // Footprint reads
    input  logic                                     exit_slice_read,
    input  logic [            3:0][FETCH_SLOT_W-1:0] exit_slice_slot,
    input  logic [            2:0]                   exit_slice_column,
    input  logic [            1:0]                   exit_slice_row,
    input  logic [SLICE_LINES-1:0]                   tag_slice_zero,
    output logic [            3:0][     TEXEL_W-1:0] slice_exit_texel
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned WORD_TEXELS = TEXELS_PER_BEAT / 2;
  localparam int unsigned WORD_W = WORD_TEXELS * TEXEL_W;
  localparam int unsigned BANK_WORDS = 2 * SLICE_LINES;
  localparam int unsigned WORD_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned SLOT_W = $clog2(SLICE_LINES);

  // Bank index is {row parity, column parity}. A bank word holds the four
  // texels of one parity in one tile row, and a line takes two words.

  // ---------------------------------------------------------------------------
  // Fill side
  // ---------------------------------------------------------------------------
  logic [1:0][WORD_W-1:0] fill_word;
  logic [WORD_ADDR_W-1:0] fill_address;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      for (int texel = 0; texel < WORD_TEXELS; texel++) begin
        fill_word[parity][texel*TEXEL_W+:TEXEL_W] =
            fill_slice_data[(2*texel+parity)*TEXEL_W+:TEXEL_W];
      end
    end
  end

  assign fill_address = {fill_slice_slot[SLOT_W-1:0], fill_slice_row[1]};

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][WORD_ADDR_W-1:0] read_address;
  logic [      3:0][            1:0] texel_bank;
  logic [      3:0][            1:0] texel_word_lane;
  logic [      3:0]                  texel_zero;
  logic [      3:0][            1:0] texel_bank_q;
  logic [      3:0][            1:0] texel_word_lane_q;
  logic [      3:0]                  texel_zero_q;

  always_comb begin
    for (int texel = 0; texel < 4; texel++) begin
      logic [2:0] column;
      logic [1:0] row;
      column                            = exit_slice_column + 3'(texel & 1);
      row                               = exit_slice_row + 2'(texel >> 1);
      texel_bank[texel]                 = {row[0], column[0]};
      texel_word_lane[texel]            = column[2:1];
      texel_zero[texel]                 = tag_slice_zero[exit_slice_slot[texel][SLOT_W-1:0]];
      read_address[{row[0], column[0]}] = {exit_slice_slot[texel][SLOT_W-1:0], row[1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      texel_bank_q      <= '0;
      texel_word_lane_q <= '0;
      texel_zero_q      <= '0;
    end else if (exit_slice_read) begin
      texel_bank_q      <= texel_bank;
      texel_word_lane_q <= texel_word_lane;
      texel_zero_q      <= texel_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][WORD_W-1:0] bank_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int unsigned ROW_PARITY = bank / 2;
    localparam int unsigned COLUMN_PARITY = bank % 2;

    slv_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (fill_slice_write && (fill_slice_row[0] == 1'(ROW_PARITY))),
        .wr_addr(fill_address),
        .wr_data(fill_word[COLUMN_PARITY]),
        .rd_en  (exit_slice_read),
        .rd_addr(read_address[bank]),
        .rd_data(bank_data[bank])
    );
  end

  always_comb begin
    for (int texel = 0; texel < 4; texel++) begin
      slice_exit_texel[texel] = texel_zero_q[texel] ? '0 :
          bank_data[texel_bank_q[texel]][texel_word_lane_q[texel]*TEXEL_W+:TEXEL_W];
    end
  end

endmodule
