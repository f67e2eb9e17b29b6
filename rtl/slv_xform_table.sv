// =============================================================================
// slv_xform_table.sv : two banks of per-layer transforms for one eye
// =============================================================================

module slv_xform_table
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned READ_PORTS = 5
) (
    input logic clk,
    input logic rst_n,

    // Writes from slice setup, already filtered to this eye
    input logic                     setup_table_write,
    input logic                     setup_table_bank,
    input logic  [     LAYER_W-1:0] setup_table_layer,
    input logic  [TABLE_WORD_W-1:0] setup_table_word,
    input fp32_t                    setup_table_data,

    // Reads, entry valid on the next cycle
    input  logic             [READ_PORTS-1:0]              unit_table_read,
    input  logic             [READ_PORTS-1:0]              unit_table_bank,
    input  logic             [READ_PORTS-1:0][LAYER_W-1:0] unit_table_layer,
    output slv_table_entry_t [READ_PORTS-1:0]              table_unit_entry
);

  localparam int unsigned ROWS = 2 * MAX_LAYERS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned HALF_W = XFORM_WORDS * 32;
  localparam int unsigned BOUND_PORT = READ_PORTS - 1;
  localparam logic [TABLE_WORD_W-1:0] LAST_COUNT = TABLE_WORD_W'(TABLE_WORDS - 1);

  // ---------------------------------------------------------------------------
  // Entry assembly
  // ---------------------------------------------------------------------------
  // The setup writes the 24 words of one entry before any word of the next, in
  // any order. They gather here and the entry goes to the RAMs with its last
  // word, so a RAM row is written whole and needs no write mask.
  fp32_t [ TABLE_WORDS-1:0] staged_q;
  logic  [TABLE_WORD_W-1:0] staged_count_q;
  fp32_t [ TABLE_WORDS-1:0] entry_words;
  logic                     entry_write;
  logic  [       ROW_W-1:0] entry_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_count_q <= '0;
    end else if (setup_table_write) begin
      staged_count_q <= (staged_count_q == LAST_COUNT) ? '0 : staged_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_table_write) begin
      staged_q[setup_table_word] <= setup_table_data;
    end
  end

  always_comb begin
    entry_words = staged_q;
    entry_words[setup_table_word] = setup_table_data;
  end

  assign entry_write = setup_table_write && (staged_count_q == LAST_COUNT);
  assign entry_row   = ROW_W'({setup_table_layer, setup_table_bank});

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  // The binner's port, the last one, returns the bound record and the lanes'
  // ports the transform, so each port keeps a RAM of half an entry.
  for (genvar port = 0; port < READ_PORTS; port++) begin : g_port
    logic              port_read;
    logic [ ROW_W-1:0] port_row;
    logic [HALF_W-1:0] port_half;

    assign port_read = unit_table_read[port] && (32'(unit_table_layer[port]) < MAX_LAYERS);
    assign port_row  = ROW_W'({unit_table_layer[port], unit_table_bank[port]});

    slv_ram_1r1w #(
        .WIDTH(HALF_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk(clk),
        .wr_en(entry_write),
        .wr_addr(entry_row),
        .wr_data((port == BOUND_PORT) ? entry_words[TABLE_WORDS-1:XFORM_WORDS] :
                                        entry_words[XFORM_WORDS-1:0]),
        .rd_en(port_read),
        .rd_addr(port_row),
        .rd_data(port_half)
    );

    always_comb begin
      table_unit_entry[port] = '0;
      if (port == BOUND_PORT) begin
        table_unit_entry[port].bound = port_half;
      end else begin
        table_unit_entry[port].xform = port_half;
      end
    end
  end

endmodule
