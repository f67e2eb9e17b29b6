// =============================================================================
// tb_axi_read.sv : AXI read master against requester and slave models
// =============================================================================

`timescale 1ns / 1ps

module tb_axi_read
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) ();

  localparam longint WATCHDOG_IDLE = 20000;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic           [REQUESTERS-1:0] unit_axi_req_valid;
  logic           [REQUESTERS-1:0] axi_unit_req_ready;
  slv_read_req_t  [REQUESTERS-1:0] unit_axi_req;
  logic           [REQUESTERS-1:0] axi_unit_beat_valid;
  slv_read_beat_t                  axi_unit_beat;
  logic           [  AXI_ID_W-1:0] axi_arid;
  logic           [    ADDR_W-1:0] axi_araddr;
  logic           [ AXI_LEN_W-1:0] axi_arlen;
  logic           [           2:0] axi_arsize;
  logic           [           1:0] axi_arburst;
  logic                            axi_arlock;
  logic           [           3:0] axi_arcache;
  logic           [           2:0] axi_arprot;
  logic           [           3:0] axi_arqos;
  logic                            axi_arvalid;
  logic                            axi_arready;
  logic           [  AXI_ID_W-1:0] axi_rid;
  logic           [AXI_DATA_W-1:0] axi_rdata;
  logic           [           1:0] axi_rresp;
  logic                            axi_rlast;
  logic                            axi_rvalid;
  logic                            axi_rready;
  logic                            axi_event_error;
  logic                            axi_event_protocol;

  slv_axi_read #(
      .LANES_PER_EYE(LANES_PER_EYE)
  ) u_axi_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_axi_req_valid (unit_axi_req_valid),
      .axi_unit_req_ready (axi_unit_req_ready),
      .unit_axi_req       (unit_axi_req),
      .axi_unit_beat_valid(axi_unit_beat_valid),
      .axi_unit_beat      (axi_unit_beat),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arlock         (axi_arlock),
      .axi_arcache        (axi_arcache),
      .axi_arprot         (axi_arprot),
      .axi_arqos          (axi_arqos),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .axi_event_error    (axi_event_error),
      .axi_event_protocol (axi_event_protocol)
  );

  function automatic bit requester_used(input int unit);
    return (unit == GRID_REQUESTER) || ((unit % LANE_LIMIT) < LANES_PER_EYE && unit < 2 * LANE_LIMIT);
  endfunction

  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [63:0] h;
    h = value * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input longint line, input int beat);
    logic [AXI_DATA_W-1:0] data;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      data[word*32+:32] = mix({41'(line), 3'(beat), 20'(word)});
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Requester models
  // ---------------------------------------------------------------------------
  int     request_percent = 100;
  longint to_send               [REQUESTERS] [$];
  longint in_flight             [REQUESTERS] [$];
  int     grants                [REQUESTERS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_axi_req_valid <= '0;
      unit_axi_req       <= '0;
    end else begin
      for (int unit = 0; unit < REQUESTERS; unit++) begin
        if (unit_axi_req_valid[unit] && axi_unit_req_ready[unit]) begin
          in_flight[unit].push_back(to_send[unit].pop_front());
          grants[unit]++;
          unit_axi_req_valid[unit] <= 1'b0;
        end
      end
      for (int unit = 0; unit < REQUESTERS; unit++) begin
        logic taken;
        taken = unit_axi_req_valid[unit] && axi_unit_req_ready[unit];
        // The taken request has already left the queue above
        if ((!unit_axi_req_valid[unit] || taken) && to_send[unit].size() != 0 && $urandom_range(
                99
            ) < request_percent) begin
          unit_axi_req_valid[unit] <= 1'b1;
          unit_axi_req[unit].line  <= LINE_ADDR_W'(to_send[unit][0]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat checks per requester
  // ---------------------------------------------------------------------------
  int     beat_of             [REQUESTERS];
  bit     error_seen          [REQUESTERS];
  int     reads_done = 0;
  int     error_reads = 0;
  int     error_events = 0;
  int     protocol_events = 0;
  longint last_progress = 0;

  // Error plan: which beat of a read returns which response
  typedef struct {
    longint line;
    longint ready_at;
    logic [3:0][1:0] resp;
  } read_t;

  read_t slave_queue[16][$];
  read_t expect_queue[REQUESTERS][$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_event_error) error_events++;
      if (axi_event_protocol) protocol_events++;
      for (int unit = 0; unit < REQUESTERS; unit++) begin
        if (axi_unit_beat_valid[unit]) begin
          read_t read;
          bit    want_error;
          last_progress = cycle;
          if (!requester_used(unit) || expect_queue[unit].size() == 0) begin
            $error("beat for requester %0d with no read", unit);
            errors++;
          end else begin
            read = expect_queue[unit][0];
            if (in_flight[unit].size() == 0 || in_flight[unit][0] != read.line) begin
              $error(
                  "requester %0d: read of line %h returned out of order (%0d in flight, head %h)",
                  unit, read.line, in_flight[unit].size(),
                  in_flight[unit].size() ? in_flight[unit][0] : 0);
              errors++;
            end
            want_error = error_seen[unit] || read.resp[beat_of[unit]][1];
            if (axi_unit_beat.data != beat_data(
                    read.line, beat_of[unit]
                ) || axi_unit_beat.last != (beat_of[unit] == 3) ||
                    axi_unit_beat.error != want_error) begin
              $error("requester %0d line %h beat %0d: data, last or error wrong", unit, read.line,
                     beat_of[unit]);
              errors++;
            end
            error_seen[unit] = want_error;
            beat_of[unit]++;
            if (beat_of[unit] == 4) begin
              if (want_error) error_reads++;
              beat_of[unit]    = 0;
              error_seen[unit] = 1'b0;
              reads_done++;
              void'(expect_queue[unit].pop_front());
              void'(in_flight[unit].pop_front());
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI slave model
  // ---------------------------------------------------------------------------
  int   arready_percent = 80;
  bit   arready_midcycle = 1'b0;
  logic arready_edge;
  logic arready_mid;
  int   rvalid_percent = 90;
  int   latency_min = 20;
  int   latency_max = 200;
  int   error_percent = 0;
  int   stray_percent = 0;
  int   outstanding = 0;
  int   outstanding_peak = 0;
  int   strays_sent = 0;
  int   beat_index              [16];
  int   ar_order                [ $];
  bit   stray_now = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready_edge <= 1'b0;
      axi_rvalid   <= 1'b0;
      axi_rid      <= '0;
      axi_rdata    <= '0;
      axi_rresp    <= '0;
      axi_rlast    <= 1'b0;
      outstanding  <= 0;
      for (int id = 0; id < 16; id++) begin
        slave_queue[id].delete();
        beat_index[id] = 0;
      end
    end else begin
      if (axi_arvalid && axi_arready) begin
        read_t read;
        if (axi_arlen != 8'd3 || axi_arsize != 3'd5 || axi_arburst != 2'd1 || axi_arcache != 4'b0011 ||
            axi_arlock || axi_arprot != '0 || axi_arqos != '0 || axi_araddr[6:0] != '0) begin
          $error("AR attributes wrong");
          errors++;
        end
        if (!requester_used(int'(axi_arid))) begin
          $error("ARID %0d names an unused requester", axi_arid);
          errors++;
        end
        read.line     = longint'(axi_araddr >> 7);
        read.ready_at = cycle + latency_min + $urandom_range(latency_max - latency_min);
        for (int beat = 0; beat < 4; beat++) begin
          read.resp[beat] = ($urandom_range(99) < error_percent) ?
              (($urandom_range(1) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : AXI_RESP_OKAY;
        end
        slave_queue[axi_arid].push_back(read);
        expect_queue[axi_arid].push_back(read);
        ar_order.push_back(int'(axi_arid));
      end
      arready_edge <= ($urandom_range(99) < arready_percent);

      if (axi_rvalid && axi_rready && slave_queue[axi_rid].size() != 0 && !stray_now) begin
        beat_index[axi_rid]++;
        if (axi_rlast) begin
          void'(slave_queue[axi_rid].pop_front());
          beat_index[axi_rid] = 0;
        end
      end
      if (!axi_rvalid || axi_rready) begin
        int candidates[$];
        int idle_ids  [$];
        candidates.delete();
        idle_ids.delete();
        axi_rvalid <= 1'b0;
        stray_now  <= 1'b0;
        for (int id = 0; id < 16; id++) begin
          if (slave_queue[id].size() != 0 && slave_queue[id][0].ready_at <= cycle)
            candidates.push_back(id);
          if (slave_queue[id].size() == 0) idle_ids.push_back(id);
        end
        if ($urandom_range(999) < stray_percent && idle_ids.size() != 0) begin
          axi_rvalid <= 1'b1;
          axi_rid    <= AXI_ID_W'(idle_ids[$urandom_range(idle_ids.size() - 1)]);
          axi_rlast  <= 1'b1;
          axi_rresp  <= AXI_RESP_OKAY;
          axi_rdata  <= '1;
          stray_now  <= 1'b1;
          strays_sent++;
        end else if (candidates.size() != 0 && $urandom_range(99) < rvalid_percent) begin
          int id;
          id = candidates[$urandom_range(candidates.size()-1)];
          axi_rvalid <= 1'b1;
          axi_rid    <= AXI_ID_W'(id);
          axi_rlast  <= (beat_index[id] == 3);
          axi_rresp  <= slave_queue[id][0].resp[beat_index[id]];
          axi_rdata  <= beat_data(slave_queue[id][0].line, beat_index[id]);
        end
      end

      outstanding <= outstanding + ((axi_arvalid && axi_arready) ? 1 : 0) -
                     ((axi_rvalid && axi_rready && axi_rlast && !stray_now) ? 1 : 0);
      if (outstanding > outstanding_peak) outstanding_peak <= outstanding;
      if (outstanding > int'(READ_LIMIT)) begin
        $error("%0d reads outstanding", outstanding);
        errors++;
      end
    end
  end

  // ARREADY can also change at the falling edge, as a slave's combinational
  // ready would, so that a ready that follows it within the cycle is seen
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready_mid <= 1'b0;
    end else begin
      arready_mid <= ($urandom_range(99) < arready_percent);
    end
  end

  assign axi_arready = arready_midcycle ? arready_mid : arready_edge;

  // ---------------------------------------------------------------------------
  // Ready timing
  // ---------------------------------------------------------------------------
  // The readies are taken just after the edge and again just before the next
  // one, and must not differ.
  logic [REQUESTERS-1:0] ready_after_edge;
  int                    ready_changes = 0;

  always @(posedge clk) begin
    #0.2 ready_after_edge = axi_unit_req_ready;
    #1.6
    if (rst_n && axi_unit_req_ready !== ready_after_edge) begin
      if (ready_changes == 0) begin
        $error("requester ready changed within a cycle, from %b to %b", ready_after_edge,
               axi_unit_req_ready);
      end
      ready_changes++;
    end
  end

  // Cycles from a request's handshake to its ARVALID, on an idle channel
  longint taken_cycle;
  int     request_latency = -1;

  task automatic measure_latency();
    int unit;
    unit = GRID_REQUESTER;
    to_send[unit].push_back(longint'(unit) << 28);
    do @(posedge clk); while (!(unit_axi_req_valid[unit] && axi_unit_req_ready[unit]));
    taken_cycle = cycle;
    do @(posedge clk); while (!axi_arvalid);
    request_latency = int'(cycle - taken_cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  task automatic queue_reads(input int per_requester);
    for (int unit = 0; unit < REQUESTERS; unit++) begin
      if (requester_used(unit)) begin
        for (int read = 0; read < per_requester; read++) begin
          to_send[unit].push_back((longint'(unit) << 28) + longint'($urandom_range(1 << 24)));
        end
      end
    end
  endtask

  function automatic int pending();
    int total;
    total = 0;
    for (int unit = 0; unit < REQUESTERS; unit++) begin
      total += to_send[unit].size() + in_flight[unit].size();
    end
    return total;
  endfunction

  task automatic wait_drained(input string phase);
    last_progress = cycle;
    while (pending() != 0 || axi_rvalid) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG_IDLE) begin
        $error("%s: no progress, %0d reads pending", phase, pending());
        $display("FAIL tb_axi_read");
        $finish;
      end
    end
    repeat (10) @(posedge clk);
    $display("%s: done at cycle %0d, %0d reads, %0d errors", phase, cycle, reads_done, errors);
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    for (int unit = 0; unit < REQUESTERS; unit++) begin
      to_send[unit].delete();
      in_flight[unit].delete();
      expect_queue[unit].delete();
      beat_of[unit]    = 0;
      error_seen[unit] = 1'b0;
      grants[unit]     = 0;
    end
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int used;
    int low;
    int high;
    used = 0;
    for (int unit = 0; unit < REQUESTERS; unit++) used += requester_used(unit);
    $display("tb_axi_read: %0d lanes per eye, %0d requesters in use", LANES_PER_EYE, used);
    reset_all();

    // Ordering per ID with interleaved beats, backpressure and random latency
    queue_reads(60);
    wait_drained("ordering");

    // Outstanding limit under long latency
    latency_min     = 1500;
    latency_max     = 1600;
    arready_percent = 100;
    queue_reads(40);
    wait_drained("outstanding limit");
    $display("peak outstanding %0d", outstanding_peak);
    if (outstanding_peak != int'(READ_LIMIT)) begin
      $error("peak of %0d reads outstanding, expected %0d", outstanding_peak, READ_LIMIT);
      errors++;
    end

    // Round robin among requesters that always ask
    latency_min = 5;
    latency_max = 30;
    for (int unit = 0; unit < REQUESTERS; unit++) grants[unit] = 0;
    ar_order.delete();
    queue_reads(50);
    wait_drained("round robin");
    for (int index = 1; index < ar_order.size() && index < used * 40; index++) begin
      int next;
      next = ar_order[index-1];
      do next = (next + 1) % REQUESTERS; while (!requester_used(next));
      if (ar_order[index] != next) begin
        $error("grant %0d went to %0d after %0d", index, ar_order[index], ar_order[index-1]);
        errors++;
        break;
      end
    end

    // Error responses and stray beats
    error_percent   = 10;
    stray_percent   = 20;
    rvalid_percent  = 70;
    error_events    = 0;
    error_reads     = 0;
    protocol_events = 0;
    strays_sent     = 0;
    queue_reads(60);
    wait_drained("errors and strays");

    // Strays go on while the phase drains, so the last one's event can still
    // be in flight: stop them and let it arrive before counting
    stray_percent = 0;
    wait_drained("strays settled");
    $display("%0d reads with errors, %0d error events, %0d strays, %0d protocol events",
             error_reads, error_events, strays_sent, protocol_events);
    if (error_events != error_reads || error_reads == 0) begin
      $error("%0d error events for %0d errored reads", error_events, error_reads);
      errors++;
    end
    if (protocol_events != strays_sent || strays_sent == 0) begin
      $error("%0d protocol events for %0d stray beats", protocol_events, strays_sent);
      errors++;
    end
    error_percent = 0;
    stray_percent = 0;

    // ARREADY changing within the cycle, which no requester ready may follow
    arready_midcycle = 1'b1;
    arready_percent = 50;
    queue_reads(40);
    wait_drained("arready within the cycle");
    arready_midcycle = 1'b0;
    arready_percent  = 100;
    $display("%0d changes of a requester ready within a cycle", ready_changes);
    if (ready_changes != 0) errors++;

    // A lone request reaches the address channel two cycles after its
    // handshake: one in its queue and one in the address register
    measure_latency();
    wait_drained("latency");
    $display("request to ARVALID: %0d cycles", request_latency);
    if (request_latency != 2) begin
      $error("request reached ARVALID after %0d cycles, expected 2", request_latency);
      errors++;
    end

    // Reset in mid-traffic, then a request in the first cycle after it
    queue_reads(30);
    repeat (200) @(posedge clk);
    reset_all();
    queue_reads(20);
    wait_drained("after reset");

    if (errors == 0) $display("PASS tb_axi_read");
    else $display("FAIL tb_axi_read: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 400_000);
    $error("run did not finish");
    $display("FAIL tb_axi_read");
    $finish;
  end

endmodule
