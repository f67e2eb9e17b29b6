// =============================================================================
// slv_axi_read.sv : AXI4 read master for texel lines and grid rows
// =============================================================================

module slv_axi_read
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) (
    input logic clk,
    input logic rst_n,

    // Requesters: left lanes at 0, right lanes at LANE_LIMIT, grid at GRID_REQUESTER
    input  logic           [REQUESTERS-1:0] unit_axi_req_valid,
    output logic           [REQUESTERS-1:0] axi_unit_req_ready,
    input  slv_read_req_t  [REQUESTERS-1:0] unit_axi_req,
    output logic           [REQUESTERS-1:0] axi_unit_beat_valid,
    output slv_read_beat_t                  axi_unit_beat,

    // AXI4 read master
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [    ADDR_W-1:0] axi_araddr,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic [           3:0] axi_arqos,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,

    output logic axi_event_error,
    output logic axi_event_protocol
);

  localparam int unsigned OUTSTANDING_W = $clog2(READ_LIMIT + 1);
  localparam int unsigned IDS = 2 ** AXI_ID_W;

  localparam logic [AXI_LEN_W-1:0] BURST_LEN = AXI_LEN_W'(BEATS_PER_LINE - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  // Lanes beyond LANES_PER_EYE never request
  function automatic logic [REQUESTERS-1:0] used_requesters();
    logic [REQUESTERS-1:0] used;
    used = '0;
    for (int eye = 0; eye < EYES; eye++) begin
      for (int lane = 0; lane < LANES_PER_EYE; lane++) begin
        used[eye*LANE_LIMIT+lane] = 1'b1;
      end
    end
    used[GRID_REQUESTER] = 1'b1;
    return used;
  endfunction

  localparam logic [REQUESTERS-1:0] USED = used_requesters();

  // ---------------------------------------------------------------------------
  // Request queues
  // ---------------------------------------------------------------------------
  // A requester's ready is the fill state of its own queue, so neither its
  // valid nor ARREADY reaches a ready in the same cycle. Two entries keep a
  // requester that asks every cycle at one request per cycle.
  localparam int unsigned QUEUE_DEPTH = 2;

  logic          [REQUESTERS-1:0] queue_push;
  logic          [REQUESTERS-1:0] queue_pop;
  logic          [REQUESTERS-1:0] queue_full;
  logic          [REQUESTERS-1:0] queue_empty;
  slv_read_req_t [REQUESTERS-1:0] queue_req;

  assign queue_push = unit_axi_req_valid & ~queue_full;

  for (genvar unit = 0; unit < REQUESTERS; unit++) begin : g_queue
    if (USED[unit]) begin : g_used
      slv_fifo #(
          .WIDTH($bits(slv_read_req_t)),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (queue_push[unit]),
          .push_data(unit_axi_req[unit]),
          .pop      (queue_pop[unit]),
          .pop_data (queue_req[unit]),
          .full     (queue_full[unit]),
          .empty    (queue_empty[unit]),
          // verilator lint_off PINCONNECTEMPTY
          .count    ()
          // verilator lint_on PINCONNECTEMPTY
      );
    end else begin : g_unused
      assign queue_full[unit]  = 1'b1;
      assign queue_empty[unit] = 1'b1;
      assign queue_req[unit]   = '0;
    end
  end

  assign axi_unit_req_ready = ~queue_full;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  logic [   REQUESTERS-1:0] arb_request;
  logic [   REQUESTERS-1:0] arb_grant;
  logic                     ar_load;
  logic                     ar_room;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic                     arvalid_q;
  logic                     ar_accept;
  logic                     read_done;

  assign arb_request = ~queue_empty;
  assign ar_room     = (!arvalid_q || axi_arready) && (outstanding_q < OUTSTANDING_W'(READ_LIMIT));
  assign ar_load     = ar_room && (arb_request != '0);
  assign ar_accept   = arvalid_q && axi_arready;

  slv_rr_arbiter #(
      .N(REQUESTERS)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb_request),
      .accept (ar_load),
      .grant  (arb_grant)
  );

  assign queue_pop = ar_load ? arb_grant : '0;

  // ---------------------------------------------------------------------------
  // Address channel register
  // ---------------------------------------------------------------------------
  logic          [   AXI_ID_W-1:0] arid_q;
  logic          [LINE_ADDR_W-1:0] arline_q;
  logic          [   AXI_ID_W-1:0] grant_id;
  slv_read_req_t                   grant_req;

  always_comb begin
    grant_id  = '0;
    grant_req = '0;
    for (int unit = 0; unit < REQUESTERS; unit++) begin
      if (arb_grant[unit]) begin
        grant_id  = AXI_ID_W'(unit);
        grant_req = queue_req[unit];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_load || ar_accept) begin
      arvalid_q <= ar_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arid_q   <= '0;
      arline_q <= '0;
    end else if (ar_load) begin
      arid_q   <= grant_id;
      arline_q <= grant_req.line;
    end
  end

  assign axi_arvalid = arvalid_q;
  assign axi_arid    = arid_q;
  assign axi_araddr  = {arline_q, {LINE_OFFSET_W{1'b0}}};
  assign axi_arlen   = BURST_LEN;
  assign axi_arsize  = BURST_SIZE;
  assign axi_arburst = BURST_INCR;
  assign axi_arlock  = 1'b0;
  assign axi_arcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign axi_arprot  = '0;
  assign axi_arqos   = '0;

  // ---------------------------------------------------------------------------
  // Outstanding reads
  // ---------------------------------------------------------------------------
  // The total counts a read from its load into the address register, so the
  // limit also covers the read waiting there. Each ID counts from its address
  // handshake, before which no beat of it can be legal.
  logic [IDS-1:0][OUTSTANDING_W-1:0] id_outstanding_q;
  logic                              beat_accept;
  logic                              beat_stray;
  logic                              beat_error;

  assign beat_accept = axi_rvalid && axi_rready;
  assign beat_stray  = (32'(axi_rid) >= REQUESTERS) || (id_outstanding_q[axi_rid] == '0);
  assign read_done   = beat_accept && !beat_stray && axi_rlast;
  assign beat_error  = axi_rresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_load != read_done) begin
      outstanding_q <= ar_load ? outstanding_q + OUTSTANDING_W'(1) : outstanding_q - OUTSTANDING_W'(1);
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_id
    if (id < REQUESTERS) begin : g_used
      logic id_issue;
      logic id_done;

      assign id_issue = ar_accept && (arid_q == AXI_ID_W'(id));
      assign id_done  = read_done && (axi_rid == AXI_ID_W'(id));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          id_outstanding_q[id] <= '0;
        end else if (id_issue != id_done) begin
          id_outstanding_q[id] <= id_issue ? id_outstanding_q[id] + OUTSTANDING_W'(1)
                                           : id_outstanding_q[id] - OUTSTANDING_W'(1);
        end
      end
    end else begin : g_unused
      assign id_outstanding_q[id] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Error state per ID
  // ---------------------------------------------------------------------------
  logic [REQUESTERS-1:0] id_error_q;
  logic                  read_error;

  assign read_error = beat_error || ((32'(axi_rid) < REQUESTERS) && id_error_q[axi_rid]);

  for (genvar id = 0; id < REQUESTERS; id++) begin : g_error
    logic id_beat;

    assign id_beat = beat_accept && !beat_stray && (axi_rid == AXI_ID_W'(id));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_error_q[id] <= 1'b0;
      end else if (id_beat) begin
        id_error_q[id] <= !axi_rlast && (beat_error || id_error_q[id]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat routing
  // ---------------------------------------------------------------------------
  logic           [REQUESTERS-1:0] beat_valid_q;
  logic           [REQUESTERS-1:0] beat_route;
  slv_read_beat_t                  beat_q;
  logic                            rready_q;
  logic                            event_error_q;
  logic                            event_protocol_q;

  always_comb begin
    beat_route = '0;
    if (beat_accept && !beat_stray) begin
      beat_route[axi_rid] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= beat_route;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_accept && !beat_stray) begin
      beat_q.data  <= axi_rdata;
      beat_q.last  <= axi_rlast;
      beat_q.error <= read_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_error_q    <= 1'b0;
      event_protocol_q <= 1'b0;
    end else begin
      event_error_q    <= read_done && read_error;
      event_protocol_q <= beat_accept && beat_stray;
    end
  end

  // Ready rises in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign axi_unit_beat_valid = beat_valid_q;
  assign axi_unit_beat       = beat_q;
  assign axi_rready          = rready_q;
  assign axi_event_error     = event_error_q;
  assign axi_event_protocol  = event_protocol_q;

endmodule
