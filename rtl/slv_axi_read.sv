// =============================================================================
// slv_axi_read.sv : AXI4 read master for texel lines and grid rows
// =============================================================================

module slv_axi_read
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,

    // Requesters: left lanes at 0, right lanes at LANE_LIMIT, grid at GRID_REQUESTER
    input  logic [REQUESTERS-1:0]          unit_axi_req_valid,
    output logic [REQUESTERS-1:0]          axi_unit_req_ready,
    input  slv_read_req_t [REQUESTERS-1:0] unit_axi_req,
    output logic [REQUESTERS-1:0]          axi_unit_beat_valid,
    output slv_read_beat_t                 axi_unit_beat,

    // AXI4 read master
    output logic [AXI_ID_W-1:0]            axi_arid,
    output logic [ADDR_W-1:0]              axi_araddr,
    output logic [AXI_LEN_W-1:0]           axi_arlen,
    output logic [2:0]                     axi_arsize,
    output logic [1:0]                     axi_arburst,
    output logic                           axi_arlock,
    output logic [3:0]                     axi_arcache,
    output logic [2:0]                     axi_arprot,
    output logic [3:0]                     axi_arqos,
    output logic                           axi_arvalid,
    input  logic                           axi_arready,
    input  logic [AXI_ID_W-1:0]            axi_rid,
    input  logic [AXI_DATA_W-1:0]          axi_rdata,
    input  logic [1:0]                     axi_rresp,
    input  logic                           axi_rlast,
    input  logic                           axi_rvalid,
    output logic                           axi_rready,

    output logic                           axi_event_error,
    output logic                           axi_event_protocol
);

  assign axi_unit_req_ready = '0;
  assign axi_unit_beat_valid = '0;
  assign axi_unit_beat = '0;
  assign axi_arid = '0;
  assign axi_araddr = '0;
  assign axi_arlen = '0;
  assign axi_arsize = '0;
  assign axi_arburst = '0;
  assign axi_arlock = 1'b0;
  assign axi_arcache = '0;
  assign axi_arprot = '0;
  assign axi_arqos = '0;
  assign axi_arvalid = 1'b0;
  assign axi_rready = 1'b0;
  assign axi_event_error = 1'b0;
  assign axi_event_protocol = 1'b0;

endmodule
