// =============================================================================
// slv_ram_1rw.sv : single-port RAM
// =============================================================================

module slv_ram_1rw #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en && wr_en) begin
      mem[addr] <= wr_data;
    end
  end

  // Addresses past the end of a depth that is not a power of two read as zero
  always_ff @(posedge clk) begin
    if (en && !wr_en) begin
      rd_data <= (32'(addr) < DEPTH) ? mem[addr] : '0;
    end
  end

endmodule
