// =============================================================================
// slv_xform_table.sv : two banks of per-layer transforms for one eye
// =============================================================================

module slv_xform_table
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned READ_PORTS = 5
) (
    input  logic                                  clk,
    input  logic                                  rst_n,

    // Writes from slice setup, already filtered to this eye
    input  logic                                  setup_table_write,
    input  logic                                  setup_table_bank,
    input  logic [LAYER_W-1:0]                    setup_table_layer,
    input  logic [TABLE_WORD_W-1:0]               setup_table_word,
    input  fp32_t                                 setup_table_data,

    // Reads, entry valid on the next cycle
    input  logic [READ_PORTS-1:0]                 unit_table_read,
    input  logic [READ_PORTS-1:0]                 unit_table_bank,
    input  logic [READ_PORTS-1:0][LAYER_W-1:0]    unit_table_layer,
    output slv_table_entry_t [READ_PORTS-1:0]     table_unit_entry
);

  assign table_unit_entry = '0;

endmodule
