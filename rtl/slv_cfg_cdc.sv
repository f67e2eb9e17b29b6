// =============================================================================
// slv_cfg_cdc.sv : configuration take, counters and event crossing
// =============================================================================

module slv_cfg_cdc
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input  logic                  pclk,
    input  logic                  presetn,
    input  logic                  clk,
    input  logic                  rst_n,

    // Register side (pclk)
    input  slv_cfg_t              regs_cdc_committed,
    input  logic                  regs_cdc_enable,
    output logic                  cdc_regs_take_busy,
    input  logic                  regs_cdc_count_req,
    input  logic [3:0]            regs_cdc_count_index,
    output logic                  cdc_regs_count_ack,
    output logic [COUNTER_W-1:0]  cdc_regs_count_value,
    output logic                  cdc_regs_core_ready,
    output logic                  cdc_regs_running,
    output logic [IRQ_BITS-1:0]   cdc_regs_event,

    // Core side (clk)
    output logic                  cdc_frame_enable,
    input  logic                  frame_cdc_take_req,
    output logic                  cdc_frame_take_done,
    output logic                  cdc_frame_take_valid,
    input  logic                  frame_cdc_running,
    output slv_cfg_t              cdc_core_active,
    output slv_level_table_t      cdc_core_levels,
    input  slv_events_t           core_cdc_events
);

  assign cdc_regs_take_busy = 1'b0;
  assign cdc_regs_count_ack = 1'b0;
  assign cdc_regs_count_value = '0;
  assign cdc_regs_core_ready = 1'b0;
  assign cdc_regs_running = 1'b0;
  assign cdc_regs_event = '0;
  assign cdc_frame_enable = 1'b0;
  assign cdc_frame_take_done = 1'b0;
  assign cdc_frame_take_valid = 1'b0;
  assign cdc_core_active = '0;
  assign cdc_core_levels = '0;

endmodule
