// =============================================================================
// slv_ram_1r1w.sv : RAM with one write and one read port
// =============================================================================

module slv_ram_1r1w #(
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

`ifdef SLV_SYNTH_MACROS
  // Synthesis view with register file macros
  slv_ram_macro_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );
`else
  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read port
  // A depth that is not a power of two leaves addresses past the end, which
  // read as zero so that simulation and netlist agree.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= (32'(rd_addr) < DEPTH) ? mem[rd_addr] : '0;
    end
  end
`endif

endmodule
