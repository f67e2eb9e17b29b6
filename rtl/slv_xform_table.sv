// =============================================================================
// slv_xform_table.sv : two banks of per-layer transforms for one eye
// =============================================================================

// Flops rather than RAM: every port reads a whole 24-word entry each cycle and
// writes are single words, so a RAM would need a copy per port and a write mask.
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

  localparam int unsigned BANKS = 2;

  // ---------------------------------------------------------------------------
  // Storage, word writes
  // ---------------------------------------------------------------------------
  fp32_t [BANKS-1:0][MAX_LAYERS-1:0][TABLE_WORDS-1:0] table_word_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_layer
      for (genvar word = 0; word < TABLE_WORDS; word++) begin : g_word
        logic word_write;

        assign word_write = setup_table_write && (setup_table_bank == 1'(bank)) &&
            (32'(setup_table_layer) == layer) && (32'(setup_table_word) == word);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            table_word_q[bank][layer][word] <= '0;
          end else if (word_write) begin
            table_word_q[bank][layer][word] <= setup_table_data;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < READ_PORTS; port++) begin : g_port
    slv_table_entry_t entry;

    always_comb begin
      entry = '0;
      if (32'(unit_table_layer[port]) < MAX_LAYERS) begin
        entry = table_word_q[unit_table_bank[port]][unit_table_layer[port]];
      end
    end

    always_ff @(posedge clk) begin
      if (unit_table_read[port]) begin
        table_unit_entry[port] <= entry;
      end
    end
  end

endmodule
