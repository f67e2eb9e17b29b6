// =============================================================================
// slv_cfg_counters_check.sv : counter read crossing data assertions
// =============================================================================

module slv_cfg_counters_check
  import slv_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pclk,
    input logic                 presetn,
    input logic                 core_answer,
    input logic                 answer_core,
    input logic                 index_load,
    input logic [          3:0] fetch_index,
    input logic [COUNTER_W-1:0] core_value
);

  // Load of the value at the last clk edge
  logic value_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_loaded_q <= 1'b0;
    end else begin
      value_loaded_q <= core_answer;
    end
  end

  // ---------------------------------------------------------------------------
  // Value into pclk
  // ---------------------------------------------------------------------------
  // The crossing path is constrained to about one core period, so pclk must
  // not take the value in the clk cycle of its load, nor with a load due at
  // the next clk edge, which may coincide with the pclk edge.
  a_value_settled :
  assert property (@(posedge pclk) disable iff (!presetn)
    answer_core |-> !value_loaded_q && !core_answer)
  else $error("%m: counter value taken by pclk within a core period of its load");

  a_value_known :
  assert property (@(posedge pclk) disable iff (!presetn) answer_core |-> !$isunknown(core_value))
  else $error("%m: counter value unknown when taken by pclk");

  // ---------------------------------------------------------------------------
  // Index into clk
  // ---------------------------------------------------------------------------
  // The core can load through the index for two clk cycles after presetn
  // falls, so the index must move only through its own load. The property
  // is kept alive through presetn for that reason.
  a_index_loaded_only :
  assert property (@(posedge pclk) !index_load |=> $stable(fetch_index))
  else $error("%m: counter index moved without a load");

  a_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) core_answer |-> !$isunknown(fetch_index))
  else $error("%m: counter index unknown at the load");

endmodule

bind slv_cfg_counters slv_cfg_counters_check u_cfg_counters_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .pclk       (pclk),
    .presetn    (presetn),
    .core_answer(core_answer),
    .answer_core(answer_core),
    .index_load (index_load),
    .fetch_index(pclk_fetch_index_q),
    .core_value (core_value_q)
);
