// =============================================================================
// slv_ram_macro_1r1w.sv : 1R1W RAM tiled from register file macros
// =============================================================================

module slv_ram_macro_1r1w #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Arrays up to this size stay in flip-flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Macro kinds: depth, width and area in 0.001 um2
  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      default:     return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      default:     return 46;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      KIND_128X64: return 275188;
      KIND_64X64:  return 229324;
      default:     return 82413;
    endcase
  endfunction

  function automatic int unsigned tiled_area(int unsigned kind);
    int unsigned rows;
    int unsigned columns;
    rows    = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    columns = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return rows * columns * kind_area(kind);
  endfunction

  // The kind with the least total macro area
  function automatic int unsigned best_kind();
    int unsigned best;
    best = KIND_128X64;
    for (int unsigned kind = KIND_64X64; kind <= KIND_32X46; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_array

    // -------------------------------------------------------------------------
    // Flip-flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= (32'(rd_addr) < DEPTH) ? mem[rd_addr] : '0;
      end
    end

  end else begin : g_macro

    // -------------------------------------------------------------------------
    // Tiling
    // -------------------------------------------------------------------------
    localparam int unsigned KIND = best_kind();
    localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
    localparam int unsigned MACRO_WIDTH = kind_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [FULL_ADDR_W-1:0] wr_addr_full;
    logic [FULL_ADDR_W-1:0] rd_addr_full;
    logic [MACRO_ADDR_W-1:0] wr_addr_macro;
    logic [MACRO_ADDR_W-1:0] rd_addr_macro;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic wr_in_range;
    logic rd_in_range;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [(1<<ROW_W)-1:0][PADDED_W-1:0] row_rd_data;
    logic [ROW_W-1:0] rd_row_q;
    logic rd_in_range_q;

    // Address split
    assign wr_addr_full   = FULL_ADDR_W'(wr_addr);
    assign rd_addr_full   = FULL_ADDR_W'(rd_addr);
    assign wr_addr_macro  = wr_addr_full[MACRO_ADDR_W-1:0];
    assign rd_addr_macro  = rd_addr_full[MACRO_ADDR_W-1:0];
    assign wr_row         = wr_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign rd_row         = rd_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign wr_in_range    = 32'(wr_addr) < DEPTH;
    assign rd_in_range    = 32'(rd_addr) < DEPTH;
    assign wr_data_padded = PADDED_W'(wr_data);

    // Macro array
    for (genvar row = 0; row < (1 << ROW_W); row++) begin : g_row
      if (row < ROWS) begin : g_used
        logic row_wr_en;
        logic row_rd_en;

        assign row_wr_en = wr_en && wr_in_range && (wr_row == ROW_W'(row));
        assign row_rd_en = rd_en && rd_in_range && (rd_row == ROW_W'(row));

        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          logic [MACRO_WIDTH-1:0] column_wr_data;
          logic [MACRO_WIDTH-1:0] column_rd_data;

          assign column_wr_data = wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = column_rd_data;

          if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_macro),
                .rdata_out(column_rd_data),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_macro),
                .wdata_in (column_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_macro),
                .rdata_out(column_rd_data),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_macro),
                .wdata_in (column_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_macro),
                .rdata_out(column_rd_data),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_macro),
                .wdata_in (column_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end else begin : g_unused
        assign row_rd_data[row] = '0;
      end
    end

    // Read row select
    // The row and range flag are held with the macros' outputs while rd_en is
    // low, so the read data stays as it was, as in the behavioural model.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q      <= rd_row;
        rd_in_range_q <= rd_in_range;
      end
    end

    assign rd_data = rd_in_range_q ? row_rd_data[rd_row_q][WIDTH-1:0] : '0;

  end

endmodule
