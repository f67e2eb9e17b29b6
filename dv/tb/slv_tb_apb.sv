// =============================================================================
// slv_tb_apb.sv : APB4 requester with read, write and error tasks
// =============================================================================

module slv_tb_apb
  import slv_pkg::*;
  import slv_tb_sb_pkg::*;
(
    input  logic                  pclk,
    input  logic                  presetn,
    output logic [APB_ADDR_W-1:0] apb_paddr,
    output logic                  apb_psel,
    output logic                  apb_penable,
    output logic                  apb_pwrite,
    output logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [           3:0] apb_pstrb,
    output logic [           2:0] apb_pprot,
    input  logic [APB_DATA_W-1:0] apb_prdata,
    input  logic                  apb_pready,
    input  logic                  apb_pslverr
);

  localparam int WAIT_LIMIT = 20000;

  int longest_wait = 0;

  // A bridge may drive any PWDATA while a read waits, so with this set it
  // drives a new value in every wait state of a read
  bit vary_read_wdata = 1'b0;
  int read_wdata_changes = 0;

  initial begin
    vary_read_wdata = $test$plusargs("vary_read_wdata");
    apb_paddr   = '0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    apb_pprot   = '0;
  end

  // ---------------------------------------------------------------------------
  // One transfer, starting at the next rising edge
  // ---------------------------------------------------------------------------
  task automatic transfer(input logic [APB_ADDR_W-1:0] address, input bit is_write,
                          input logic [31:0] wdata, input logic [3:0] strobe,
                          output logic [31:0] rdata, output bit slverr, output bit aborted);
    int waited;

    // Drive and sample on the falling edge, away from the block's own edge
    if (pclk !== 1'b0) @(negedge pclk);
    apb_paddr   = address;
    apb_pwrite  = is_write;
    apb_pwdata  = is_write ? wdata : $urandom;
    apb_pstrb   = is_write ? strobe : 4'h0;
    apb_pprot   = 3'($urandom);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    @(negedge pclk);
    apb_penable = 1'b1;
    waited      = 0;
    aborted     = 0;
    forever begin
      // Let outputs that follow PENABLE settle before sampling them
      #1;
      if (!presetn) begin
        aborted = 1;
        break;
      end
      if (apb_pready === 1'b1) break;
      waited++;
      if (waited > WAIT_LIMIT) begin
        sb.error($sformatf("APB access to 0x%03h waited over %0d cycles", address, WAIT_LIMIT));
        aborted = 1;
        break;
      end
      @(negedge pclk);
      if (!is_write && vary_read_wdata) begin
        apb_pwdata = apb_pwdata ^ ($urandom | 32'h1);
        read_wdata_changes++;
      end
    end
    if (waited > longest_wait) longest_wait = waited;
    rdata  = apb_prdata;
    slverr = (apb_pslverr === 1'b1);
    if (!aborted && (apb_pslverr !== 1'b0 && apb_pslverr !== 1'b1 || !is_write && $isunknown(
            apb_prdata
        )))
      sb.error($sformatf("APB access to 0x%03h completed with unknown PSLVERR or PRDATA", address));
    @(negedge pclk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    if (is_write && !aborted && !slverr) sb.apb_written(int'(address), wdata, strobe);
  endtask

  // ---------------------------------------------------------------------------
  // Tasks for tests
  // ---------------------------------------------------------------------------
  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    bit slverr, aborted;
    transfer(address, 1'b1, data, strobe, rdata, slverr, aborted);
    if (slverr) sb.error($sformatf("APB write to 0x%03h failed with PSLVERR", address));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    bit slverr, aborted;
    transfer(address, 1'b0, 32'h0, 4'h0, data, slverr, aborted);
    if (slverr) sb.error($sformatf("APB read of 0x%03h failed with PSLVERR", address));
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask))
      sb.error($sformatf("APB read of 0x%03h gave 0x%08h, expected 0x%08h", address, data, expected
               ));
  endtask

  // An access that must end with PSLVERR and change nothing
  task automatic expect_error(input logic [APB_ADDR_W-1:0] address, input bit is_write,
                              input logic [31:0] data = 32'h0);
    logic [31:0] rdata;
    bit slverr, aborted;
    transfer(address, is_write, data, 4'hF, rdata, slverr, aborted);
    if (!slverr)
      sb.error($sformatf(
               "APB %s of 0x%03h completed without PSLVERR", is_write ? "write" : "read", address));
  endtask

  // Returns the number of wait cycles, for counter reads
  task automatic timed_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data,
                            output int waited, output bit aborted);
    bit slverr;
    int previous;
    previous = longest_wait;
    longest_wait = 0;
    transfer(address, 1'b0, 32'h0, 4'h0, data, slverr, aborted);
    waited = longest_wait;
    if (previous > longest_wait) longest_wait = previous;
    if (slverr) sb.error($sformatf("APB read of 0x%03h failed with PSLVERR", address));
  endtask

endmodule
