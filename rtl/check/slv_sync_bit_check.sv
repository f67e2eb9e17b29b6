// =============================================================================
// slv_sync_bit_check.sv : synchronizer output assertions
// =============================================================================

module slv_sync_bit_check #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic sync_out
);

  initial begin
    if (STAGES < 2) begin
      $error("%m: a synchronizer needs at least two stages");
    end
  end

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sync_out))
  else $error("%m: synchronized level unknown");

endmodule

bind slv_sync_bit slv_sync_bit_check #(
    .STAGES(STAGES)
) u_sync_bit_check (
    .clk     (clk),
    .rst_n   (rst_n),
    .sync_out(sync_out)
);
