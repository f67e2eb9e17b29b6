// =============================================================================
// slv_ram_1r1w_check.sv : address assertions of the two-port RAM
// =============================================================================

module slv_ram_1r1w_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  a_write_address :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && (32'(wr_addr) < DEPTH))
  else $error("%m: write address %0d outside the RAM", wr_addr);

  a_read_address :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && (32'(rd_addr) < DEPTH))
  else $error("%m: read address %0d outside the RAM", rd_addr);

endmodule

bind slv_ram_1r1w slv_ram_1r1w_check #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_1r1w_check (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
