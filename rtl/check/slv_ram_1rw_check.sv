// =============================================================================
// slv_ram_1rw_check.sv : address assertions of the single-port RAM
// =============================================================================

module slv_ram_1rw_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic              wr_en,
    input logic [ADDR_W-1:0] addr
);

  a_access_known :
  assert property (@(posedge clk) en |-> !$isunknown({wr_en, addr}))
  else $error("%m: access with unknown write enable or address");

  a_address :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
  else $error("%m: address %0d outside the RAM", addr);

endmodule

bind slv_ram_1rw slv_ram_1rw_check #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_1rw_check (
    .clk  (clk),
    .en   (en),
    .wr_en(wr_en),
    .addr (addr)
);
