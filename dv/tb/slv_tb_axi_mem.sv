// =============================================================================
// slv_tb_axi_mem.sv : AXI4 read slave over the shared sparse memory
// =============================================================================

module slv_tb_axi_mem
  import slv_pkg::*;
  import slv_tb_sb_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  AXI_ID_W-1:0] axi_arid,
    input  logic [    ADDR_W-1:0] axi_araddr,
    input  logic [ AXI_LEN_W-1:0] axi_arlen,
    input  logic [           2:0] axi_arsize,
    input  logic [           1:0] axi_arburst,
    input  logic                  axi_arlock,
    input  logic [           3:0] axi_arcache,
    input  logic [           2:0] axi_arprot,
    input  logic [           3:0] axi_arqos,
    input  logic                  axi_arvalid,
    output logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [           1:0] axi_rresp,
    output logic                  axi_rlast,
    output logic                  axi_rvalid,
    input  logic                  axi_rready
);

  localparam int IDS = 1 << AXI_ID_W;

  typedef struct {
    longint unsigned address;
    longint          ready;
    int              beat;
    int              error_beat;
  } tb_read_t;

  // Knobs
  int                      latency_min = 100;
  int                      latency_max = 425;
  int                      ar_stall_percent = 0;
  int                      r_gap_percent = 0;
  int                      error_percent = 0;
  bit                      error_on_grid = 1'b0;
  bit                      error_on_texels = 1'b1;
  int                      stray_pending = 0;
  int                      stray_id = 12;
  longint                  pause_until = 0;
  longint                  ar_pause_until = 0;

  // Figures
  longint                  reads = 0;
  longint                  beats = 0;
  longint                  grid_reads = 0;
  int                      outstanding = 0;
  longint                  accepted = 0;
  longint                  completed = 0;
  int                      most_outstanding = 0;
  longint                  ar_stall_cycles = 0;

  tb_read_t                queue                  [IDS][$];
  int                      current_id = -1;
  bit                      ar_held = 1'b0;
  logic     [AXI_ID_W-1:0] held_id;
  logic     [  ADDR_W-1:0] held_address;

  initial begin
    axi_arready = 1'b0;
    axi_rid     = '0;
    axi_rdata   = '0;
    axi_rresp   = '0;
    axi_rlast   = 1'b0;
    axi_rvalid  = 1'b0;
  end

  task automatic inject_stray(input int id);
    stray_id = id;
    stray_pending++;
  endtask

  function automatic bit id_in_use(input int id);
    if (id == GRID_REQUESTER) return 1'b1;
    if (id < LANES) return 1'b1;
    if (id >= LANE_LIMIT && id < LANE_LIMIT + LANES) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Read address channel
  // ---------------------------------------------------------------------------
  int reset_cycles = 0;

  int run_cycles = 0;

  always @(posedge clk) begin
    tb_read_t request;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    run_cycles   = rst_n ? run_cycles + 1 : 0;
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) queue[id].delete();
      accepted = completed;
      outstanding = 0;
      axi_arready <= 1'b0;
      ar_held = 1'b0;
      if (reset_cycles > 1 && axi_arvalid !== 1'b0) sb.error("ARVALID high during a core reset");
      if (reset_cycles > 1 && axi_rready !== 1'b0) sb.error("RREADY high during a core reset");
    end else begin
      // A registered RREADY rises at the first edge after the release
      if (run_cycles > 1 && axi_rready !== 1'b1) sb.error("RREADY low out of reset");
      if (ar_held && (axi_arvalid !== 1'b1 || axi_arid !== held_id || axi_araddr !== held_address))
        sb.error("AR request changed or withdrawn before it was accepted");
      ar_held = 1'b0;
      if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
        if (axi_arlen !== 8'd3 || axi_arsize !== 3'd5 || axi_arburst !== 2'd1 || axi_arlock !== 1'b0
            || axi_arcache !== 4'b0011 || axi_arprot !== 3'd0 || axi_arqos !== 4'd0)
          sb.error($sformatf(
                   "AR fields len %0d size %0d burst %0d lock %0d cache %0h prot %0d qos %0d",
                   axi_arlen,
                   axi_arsize,
                   axi_arburst,
                   axi_arlock,
                   axi_arcache,
                   axi_arprot,
                   axi_arqos
                   ));
        if (axi_araddr[6:0] !== 7'h0)
          sb.error($sformatf("AR address 0x%010h not line aligned", axi_araddr));
        if (!id_in_use(int'(axi_arid))) sb.error($sformatf("AR uses ID %0d", axi_arid));
        request.address = longint'(axi_araddr);
        request.ready = sb.cycle + latency_min + $urandom % (latency_max - latency_min + 1);
        request.beat = 0;
        request.error_beat = ($urandom % 100 < error_percent) ? int'($urandom % 4) : -1;
        if (int'(axi_arid) == GRID_REQUESTER && !error_on_grid) request.error_beat = -1;
        if (int'(axi_arid) != GRID_REQUESTER && !error_on_texels) request.error_beat = -1;
        if (request.error_beat >= 0)
          sb.mark($sformatf("read answered with an error on beat %0d", request.error_beat));
        queue[axi_arid].push_back(request);
        reads++;
        if (int'(axi_arid) == GRID_REQUESTER) grid_reads++;
        accepted++;
        outstanding = int'(accepted - completed);
        if (outstanding > most_outstanding) most_outstanding = outstanding;
        if (outstanding > READ_LIMIT)
          sb.error($sformatf("%0d reads outstanding, limit %0d", outstanding, READ_LIMIT));
      end else if (axi_arvalid === 1'b1) begin
        ar_held = 1'b1;
        held_id = axi_arid;
        held_address = axi_araddr;
        ar_stall_cycles++;
        sb.mark("AR held by ARREADY low");
      end
      axi_arready <= ($urandom % 100) >= ar_stall_percent && sb.cycle >= ar_pause_until;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data channel, beats of different IDs interleaved
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int candidates[$];
    int id;
    if (!rst_n) begin
      axi_rvalid <= 1'b0;
      current_id = -1;
    end else begin
      if (axi_rvalid && axi_rready) begin
        beats++;
        if (current_id >= 0) begin
          if (queue[current_id][0].error_beat >= 0 && queue[current_id][0].beat == 3)
            sb.expect_axi_errors++;
          queue[current_id][0].beat++;
          if (queue[current_id][0].beat == BEATS_PER_LINE) begin
            void'(queue[current_id].pop_front());
            completed++;
          end
        end else begin
          sb.expect_protocol_errors++;
        end
        axi_rvalid <= 1'b0;
      end
      if (!axi_rvalid || axi_rready) begin
        candidates.delete();
        for (int k = 0; k < IDS; k++) begin
          if (queue[k].size() != 0 && queue[k][0].ready <= sb.cycle) candidates.push_back(k);
        end
        if (stray_pending > 0 && queue[stray_id].size() == 0) begin
          stray_pending--;
          current_id = -1;
          axi_rid    <= AXI_ID_W'(stray_id);
          axi_rdata  <= {8{$urandom}};
          axi_rresp  <= AXI_RESP_OKAY;
          axi_rlast  <= 1'b1;
          axi_rvalid <= 1'b1;
        end else if (candidates.size() != 0 && ($urandom % 100) >= r_gap_percent
                     && sb.cycle >= pause_until) begin
          id = candidates[$urandom%candidates.size()];
          if (current_id >= 0 && id != current_id && queue[current_id].size() != 0
              && queue[current_id][0].beat != 0)
            sb.mark("R beats of two IDs interleaved");
          current_id = id;
          axi_rid <= AXI_ID_W'(id);
          axi_rdata <= sb.memory.read_beat(queue[id][0].address + 32 * queue[id][0].beat);
          axi_rresp <= (queue[id][0].error_beat == queue[id][0].beat) ?
              (($urandom % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : AXI_RESP_OKAY;
          axi_rlast <= (queue[id][0].beat == BEATS_PER_LINE - 1);
          axi_rvalid <= 1'b1;
        end
      end
    end
  end

endmodule
