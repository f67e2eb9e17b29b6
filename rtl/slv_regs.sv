// =============================================================================
// slv_regs.sv : APB4 registers and layer table
// =============================================================================

module slv_regs
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input  logic                   pclk,
    input  logic                   presetn,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0]  apb_paddr,
    input  logic                   apb_psel,
    input  logic                   apb_penable,
    input  logic                   apb_pwrite,
    input  logic [APB_DATA_W-1:0]  apb_pwdata,
    input  logic [3:0]             apb_pstrb,
    input  logic [2:0]             apb_pprot,
    output logic [APB_DATA_W-1:0]  apb_prdata,
    output logic                   apb_pready,
    output logic                   apb_pslverr,
    output logic                   irq,

    // Configuration crossing
    output slv_cfg_t               regs_cdc_committed,
    output logic                   regs_cdc_enable,
    input  logic                   cdc_regs_take_busy,
    output logic                   regs_cdc_count_req,
    output logic [3:0]             regs_cdc_count_index,
    input  logic                   cdc_regs_count_ack,
    input  logic [COUNTER_W-1:0]   cdc_regs_count_value,
    input  logic                   cdc_regs_core_ready,
    input  logic                   cdc_regs_running,
    input  logic [IRQ_BITS-1:0]    cdc_regs_event
);

  assign apb_prdata = '0;
  assign apb_pready = 1'b1;
  assign apb_pslverr = 1'b0;
  assign irq = 1'b0;
  assign regs_cdc_committed = '0;
  assign regs_cdc_enable = 1'b0;
  assign regs_cdc_count_req = 1'b0;
  assign regs_cdc_count_index = '0;

endmodule
