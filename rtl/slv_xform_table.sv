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
  // Layer origin of the binner's record
  // ---------------------------------------------------------------------------
  // The setup writes the layer-from-eye translation t in the record's origin
  // words. The origin in eye space, o = -B t with B the record's rotation, is
  // formed here on one multiply-add, three chains of three steps, before the
  // record is written. The next entry of the eye ends at least
  // TABLE_ORIGIN_LATENCY cycles later, as the program generator checks.
  typedef struct packed {
    logic [1:0] row;
    logic [1:0] step;
  } origin_tag_t;

  localparam int unsigned ORIGIN_ROWS = 3;
  localparam logic [1:0] LAST_STEP = 2'd2;

  if (TABLE_ORIGIN_LATENCY != 3 * FP_FMA_LATENCY + 4) begin : g_origin_latency
    $error("slv_xform_table: TABLE_ORIGIN_LATENCY does not match the origin schedule");
  end

  slv_mat34_t              record_q;
  logic        [ROW_W-1:0] record_row_q;
  logic        [      1:0] start_row_q;
  logic                    start_busy_q;
  logic                    issue_valid;
  origin_tag_t             issue_tag;
  origin_tag_t             result_tag;
  logic                    result_valid;
  fp32_t                   origin_a;
  fp32_t                   origin_b;
  fp32_t                   origin_c;
  fp32_t                   origin_y;
  logic                    record_write_q;

  always_ff @(posedge clk) begin
    if (entry_write) begin
      record_q     <= entry_words[TABLE_WORDS-1:XFORM_WORDS];
      record_row_q <= entry_row;
    end else if (result_valid && result_tag.step == LAST_STEP) begin
      for (int row = 0; row < ORIGIN_ROWS; row++) begin
        if (result_tag.row == 2'(row)) record_q[row][3] <= origin_y;
      end
    end
  end

  // Step 0 of each row issues on the three cycles after the entry, the later
  // steps as the previous result of their row returns.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_busy_q <= 1'b0;
      start_row_q  <= '0;
    end else if (entry_write) begin
      start_busy_q <= 1'b1;
      start_row_q  <= '0;
    end else if (start_busy_q) begin
      start_busy_q <= (start_row_q != 2'(ORIGIN_ROWS - 1));
      start_row_q  <= start_row_q + 2'd1;
    end
  end

  always_comb begin
    issue_valid = 1'b0;
    issue_tag   = '0;
    if (start_busy_q) begin
      issue_valid = 1'b1;
      issue_tag   = '{row: start_row_q, step: 2'd0};
    end else if (result_valid && result_tag.step != LAST_STEP) begin
      issue_valid = 1'b1;
      issue_tag   = '{row: result_tag.row, step: result_tag.step + 2'd1};
    end
  end

  // o_r = -B[r][2] t_2 + (-B[r][1] t_1 + (-B[r][0] t_0)), read through a
  // fourth row of zeros so that every tag value selects a word
  fp32_t [3:0][3:0] record_rows;

  assign record_rows = {{4{FP32_ZERO}}, record_q};
  assign origin_a = {
    ~record_rows[issue_tag.row][issue_tag.step][31],
    record_rows[issue_tag.row][issue_tag.step][30:0]
  };
  assign origin_b = record_rows[issue_tag.step][3];
  assign origin_c = (issue_tag.step == 2'd0) ? FP32_ZERO : origin_y;

  slv_fp_fma u_origin_fma (
      .clk(clk),
      .en (1'b1),
      .a  (origin_a),
      .b  (origin_b),
      .c  (origin_c),
      .y  (origin_y)
  );

  slv_delay #(
      .WIDTH  ($bits(origin_tag_t)),
      .LATENCY(FP_FMA_LATENCY)
  ) u_origin_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid),
      .in_data  (issue_tag),
      .out_valid(result_valid),
      .out_data (result_tag)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_write_q <= 1'b0;
    end else begin
      record_write_q <= result_valid && (result_tag.step == LAST_STEP) &&
                        (result_tag.row == 2'(ORIGIN_ROWS - 1));
    end
  end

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
        .wr_en((port == BOUND_PORT) ? record_write_q : entry_write),
        .wr_addr((port == BOUND_PORT) ? record_row_q : entry_row),
        .wr_data((port == BOUND_PORT) ? HALF_W'(record_q) : entry_words[XFORM_WORDS-1:0]),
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
