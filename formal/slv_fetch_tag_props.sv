// =============================================================================
// slv_fetch_tag_props.sv : proof harness of the tag pipeline
// =============================================================================

module slv_fetch_tag_props
  import slv_pkg::*;
#(
    parameter int unsigned SLICE_LINES   = 4,
    parameter int unsigned LINE_VALUES_W = 3,
    parameter int unsigned PENDING_LIMIT = 1020
) (
    input logic clk,
    input logic rst_n,
    input logic frame_tag_invalidate,

    input logic                     issue_tag_advance,
    input logic                     issue_tag_valid,
    input logic [LINE_VALUES_W-1:0] issue_tag_value,
    input logic [              3:0] issue_tag_pixels,
    input logic [FETCH_ENTRY_W-1:0] issue_tag_entry,

    input logic axi_fetch_req_ready,
    input logic axi_fetch_beat_valid,
    input logic axi_fetch_beat_error,

    input logic [3:0]                   exit_tag_drop,
    input logic [3:0][FETCH_SLOT_W-1:0] exit_tag_slot
);

  localparam int unsigned SLOT_W = $clog2(SLICE_LINES);
  localparam int unsigned QUEUE_W = $clog2(SLICE_LINES + 1);

  function automatic logic [2:0] pixel_uses(input logic [3:0] pixels);
    return 3'(pixels[0]) + 3'(pixels[1]) + 3'(pixels[2]) + 3'(pixels[3]);
  endfunction

  // ---------------------------------------------------------------------------
  // Design under proof and its fill unit
  // ---------------------------------------------------------------------------
  logic                               tag_issue_stall;
  logic                               tag_issue_busy;
  logic                               tag_quad_valid_s3;
  logic           [ FETCH_SLOT_W-1:0] tag_quad_slot_s3;
  logic                               tag_quad_wait_s3;
  logic           [  FETCH_SEQ_W-1:0] tag_quad_needed_s3;
  logic           [              3:0] tag_quad_pixels_s3;
  logic           [FETCH_ENTRY_W-1:0] tag_quad_entry_s3;
  logic                               tag_fill_alloc;
  logic           [  LINE_ADDR_W-1:0] tag_fill_line;
  logic           [ FETCH_SLOT_W-1:0] tag_fill_slot;
  logic                               fill_tag_release;
  logic           [ FETCH_SLOT_W-1:0] fill_tag_release_slot;
  logic                               fill_tag_release_error;
  logic           [  FETCH_SEQ_W-1:0] tag_exit_released;
  logic                               tag_fills_idle;
  logic           [  LINE_ADDR_W-1:0] issue_tag_line;
  slv_read_beat_t                     axi_fetch_beat;

  // Outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  SLICE_LINES-1:0] tag_slice_zero;
  logic                               fetch_axi_req_valid;
  slv_read_req_t                      fetch_axi_req;
  logic                               fill_slice_write;
  logic           [ FETCH_SLOT_W-1:0] fill_slice_slot;
  logic           [              1:0] fill_slice_row;
  logic           [   AXI_DATA_W-1:0] fill_slice_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_tag_line       = LINE_ADDR_W'(issue_tag_value);
  assign axi_fetch_beat.data  = '0;
  assign axi_fetch_beat.last  = 1'b0;
  assign axi_fetch_beat.error = axi_fetch_beat_error;

  slv_fetch_tag #(
      .SLICE_LINES(SLICE_LINES)
  ) u_tag (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_tag_invalidate  (frame_tag_invalidate),
      .issue_tag_advance     (issue_tag_advance),
      .issue_tag_valid       (issue_tag_valid),
      .issue_tag_line        (issue_tag_line),
      .issue_tag_pixels      (issue_tag_pixels),
      .issue_tag_entry       (issue_tag_entry),
      .tag_issue_stall       (tag_issue_stall),
      .tag_issue_busy        (tag_issue_busy),
      .tag_quad_valid_s3     (tag_quad_valid_s3),
      .tag_quad_slot_s3      (tag_quad_slot_s3),
      .tag_quad_wait_s3      (tag_quad_wait_s3),
      .tag_quad_needed_s3    (tag_quad_needed_s3),
      .tag_quad_pixels_s3    (tag_quad_pixels_s3),
      .tag_quad_entry_s3     (tag_quad_entry_s3),
      .tag_fill_alloc        (tag_fill_alloc),
      .tag_fill_line         (tag_fill_line),
      .tag_fill_slot         (tag_fill_slot),
      .fill_tag_release      (fill_tag_release),
      .fill_tag_release_slot (fill_tag_release_slot),
      .fill_tag_release_error(fill_tag_release_error),
      .exit_tag_drop         (exit_tag_drop),
      .exit_tag_slot         (exit_tag_slot),
      .tag_exit_released     (tag_exit_released),
      .tag_slice_zero        (tag_slice_zero),
      .tag_fills_idle        (tag_fills_idle)
  );

  slv_fetch_fill #(
      .SLICE_LINES(SLICE_LINES)
  ) u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tag_fill_alloc        (tag_fill_alloc),
      .tag_fill_line         (tag_fill_line),
      .tag_fill_slot         (tag_fill_slot),
      .fetch_axi_req_valid   (fetch_axi_req_valid),
      .axi_fetch_req_ready   (axi_fetch_req_ready),
      .fetch_axi_req         (fetch_axi_req),
      .axi_fetch_beat_valid  (axi_fetch_beat_valid),
      .axi_fetch_beat        (axi_fetch_beat),
      .fill_slice_write      (fill_slice_write),
      .fill_slice_slot       (fill_slice_slot),
      .fill_slice_row        (fill_slice_row),
      .fill_slice_data       (fill_slice_data),
      .fill_tag_release      (fill_tag_release),
      .fill_tag_release_slot (fill_tag_release_slot),
      .fill_tag_release_error(fill_tag_release_error)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow fill queue
  // ---------------------------------------------------------------------------
  // Slots of the fills allocated and not yet released, oldest first. The fill
  // number of entry i is the release count plus i plus one.
  logic [SLICE_LINES-1:0][SLOT_W-1:0] queue_q;
  logic [SLICE_LINES-1:0][SLOT_W-1:0] queue_next;
  logic [    QUEUE_W-1:0]             queue_count_q;
  logic [    QUEUE_W-1:0]             queue_count_next;
  logic [FETCH_SEQ_W-1:0]             released_q;
  logic                               last_release_q;
  logic [     SLOT_W-1:0]             last_release_slot_q;
  logic [SLICE_LINES-1:0]             queued;

  always_comb begin
    queued = '0;
    for (int entry = 0; entry < SLICE_LINES; entry++) begin
      if (QUEUE_W'(entry) < queue_count_q) begin
        queued[queue_q[entry]] = 1'b1;
      end
    end
  end

  always_comb begin
    queue_next       = queue_q;
    queue_count_next = queue_count_q;
    if (fill_tag_release && (queue_count_q != '0)) begin
      for (int entry = 0; entry < SLICE_LINES - 1; entry++) begin
        queue_next[entry] = queue_q[entry+1];
      end
      queue_count_next = queue_count_q - QUEUE_W'(1);
    end
    if (tag_fill_alloc && (queue_count_next != QUEUE_W'(SLICE_LINES))) begin
      queue_next[queue_count_next[SLOT_W-1:0]] = tag_fill_slot[SLOT_W-1:0];
      queue_count_next                         = queue_count_next + QUEUE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q             <= '0;
      queue_count_q       <= '0;
      released_q          <= '0;
      last_release_q      <= 1'b0;
      last_release_slot_q <= '0;
    end else begin
      queue_q             <= queue_next;
      queue_count_q       <= queue_count_next;
      released_q          <= released_q + FETCH_SEQ_W'(fill_tag_release);
      last_release_q      <= fill_tag_release;
      last_release_slot_q <= fill_tag_release_slot[SLOT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow lines
  // ---------------------------------------------------------------------------
  // Tag and validity of each line as the allocations, error releases and
  // invalidations seen at the ports leave it.
  logic [SLICE_LINES-1:0][LINE_VALUES_W-1:0] line_tag_q;
  logic [SLICE_LINES-1:0]                    line_valid_q;
  logic [SLICE_LINES-1:0]                    line_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_tag_q   <= '0;
      line_valid_q <= '0;
      line_used_q  <= '0;
    end else begin
      for (int line = 0; line < SLICE_LINES; line++) begin
        if (tag_fill_alloc && (tag_fill_slot[SLOT_W-1:0] == SLOT_W'(line))) begin
          line_tag_q[line]   <= tag_fill_line[LINE_VALUES_W-1:0];
          line_valid_q[line] <= 1'b1;
          line_used_q[line]  <= 1'b1;
        end else if (frame_tag_invalidate ||
                     (fill_tag_release && fill_tag_release_error &&
                      (fill_tag_release_slot[SLOT_W-1:0] == SLOT_W'(line)))) begin
          line_valid_q[line] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups in flight
  // ---------------------------------------------------------------------------
  logic                     look_valid_s1;
  logic [LINE_VALUES_W-1:0] look_value_s1;
  logic [              3:0] look_pixels_s1;
  logic [FETCH_ENTRY_W-1:0] look_entry_s1;
  logic                     look_valid_s2;
  logic [LINE_VALUES_W-1:0] look_value_s2;
  logic [              3:0] look_pixels_s2;
  logic [FETCH_ENTRY_W-1:0] look_entry_s2;
  logic                     look_valid_s3;
  logic [LINE_VALUES_W-1:0] look_value_s3;
  logic [              3:0] look_pixels_s3;
  logic [FETCH_ENTRY_W-1:0] look_entry_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_s1  <= 1'b0;
      look_value_s1  <= '0;
      look_pixels_s1 <= '0;
      look_entry_s1  <= '0;
      look_valid_s2  <= 1'b0;
      look_value_s2  <= '0;
      look_pixels_s2 <= '0;
      look_entry_s2  <= '0;
      look_valid_s3  <= 1'b0;
      look_value_s3  <= '0;
      look_pixels_s3 <= '0;
      look_entry_s3  <= '0;
    end else begin
      look_valid_s3 <= issue_tag_advance && look_valid_s2;
      if (issue_tag_advance && look_valid_s2) begin
        look_value_s3  <= look_value_s2;
        look_pixels_s3 <= look_pixels_s2;
        look_entry_s3  <= look_entry_s2;
      end
      if (issue_tag_advance) begin
        look_valid_s1  <= issue_tag_valid;
        look_value_s1  <= issue_tag_value;
        look_pixels_s1 <= issue_tag_pixels;
        look_entry_s1  <= issue_tag_entry;
        look_valid_s2  <= look_valid_s1;
        look_value_s2  <= look_value_s1;
        look_pixels_s2 <= look_pixels_s1;
        look_entry_s2  <= look_entry_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending samples
  // ---------------------------------------------------------------------------
  // Uses reported by the results and not yet dropped, per line, and the uses
  // of every lookup issued and not yet dropped.
  localparam int unsigned PENDING_W = $clog2(PENDING_LIMIT + 1) + 1;

  logic [SLICE_LINES-1:0][PENDING_W-1:0] pending_q;
  logic [SLICE_LINES-1:0][PENDING_W-1:0] pending_now;
  logic [SLICE_LINES-1:0]                drop_lines;
  logic [  PENDING_W-1:0]                outstanding_q;
  logic [  PENDING_W-1:0]                drop_count;

  always_comb begin
    drop_lines = '0;
    drop_count = '0;
    for (int texel = 0; texel < 4; texel++) begin
      if (exit_tag_drop[texel]) begin
        drop_lines[exit_tag_slot[texel][SLOT_W-1:0]] = 1'b1;
        drop_count = drop_count + PENDING_W'(1);
      end
    end
    for (int line = 0; line < SLICE_LINES; line++) begin
      pending_now[line] = pending_q[line];
      if (tag_quad_valid_s3 && (tag_quad_slot_s3[SLOT_W-1:0] == SLOT_W'(line))) begin
        pending_now[line] = pending_q[line] + PENDING_W'(pixel_uses(tag_quad_pixels_s3));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= '0;
      outstanding_q <= '0;
    end else begin
      for (int line = 0; line < SLICE_LINES; line++) begin
        pending_q[line] <= pending_now[line] - PENDING_W'(drop_lines[line]);
      end
      outstanding_q <= outstanding_q - drop_count +
          ((issue_tag_advance && issue_tag_valid) ? PENDING_W'(pixel_uses(
          issue_tag_pixels
      )) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment of the texel fetch
  // ---------------------------------------------------------------------------
  // The issue stage advances only while no lane stalls, invalidates only with
  // every pipeline and fill drained, and holds the pixels that the lookups add
  // within the latency FIFO and quad ring. Fill beats come only for requested
  // lines, and a sample leaves after its fill is released.
  always_comb begin
    if (rst_n) begin
      assume (!(tag_issue_stall && issue_tag_advance));
      assume (!(frame_tag_invalidate && (issue_tag_valid || tag_issue_busy || !tag_fills_idle)));
      assume (!(frame_tag_invalidate && (queue_count_q != '0)));
      assume (!(issue_tag_valid && (outstanding_q + PENDING_W'(4) > PENDING_W'(PENDING_LIMIT))));
      assume (!(axi_fetch_beat_valid && (queue_count_q == '0)));
      for (int texel = 0; texel < 4; texel++) begin
        if (exit_tag_drop[texel]) begin
          assume ((exit_tag_slot[texel] >> SLOT_W) == '0);
          assume (pending_q[exit_tag_slot[texel][SLOT_W-1:0]] != '0);
          assume (!queued[exit_tag_slot[texel][SLOT_W-1:0]]);
          for (int other = texel + 1; other < 4; other++) begin
            assume (!exit_tag_drop[other] || (exit_tag_slot[other] != exit_tag_slot[texel]));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [     SLOT_W-1:0] alloc_slot;
  logic [     SLOT_W-1:0] result_slot;
  logic [FETCH_SEQ_W-1:0] result_ahead;

  assign alloc_slot   = tag_fill_slot[SLOT_W-1:0];
  assign result_slot  = tag_quad_slot_s3[SLOT_W-1:0];
  assign result_ahead = tag_quad_needed_s3 - released_q;

  always_comb begin
    if (rst_n) begin

      // Allocation
      a_alloc_free :
      assert (!tag_fill_alloc || ((pending_now[alloc_slot] == '0) && !queued[alloc_slot]));
      a_alloc_room : assert (!tag_fill_alloc || ((tag_fill_slot >> SLOT_W) == '0));
      a_alloc_looked_up :
      assert (!tag_fill_alloc || (look_valid_s2 && (tag_fill_line == LINE_ADDR_W'(look_value_s2))));

      // Release order
      a_release_queued : assert (!fill_tag_release || (queue_count_q != '0));
      a_release_order :
      assert (!fill_tag_release || (fill_tag_release_slot == FETCH_SLOT_W'(queue_q[0])));
      a_released_count : assert (tag_exit_released == released_q);
      a_fills_idle : assert (tag_fills_idle == (queue_count_q == '0));

      // Results
      a_result_once : assert (tag_quad_valid_s3 == look_valid_s3);
      a_result_fields :
      assert (!tag_quad_valid_s3 ||
              ((tag_quad_pixels_s3 == look_pixels_s3) && (tag_quad_entry_s3 == look_entry_s3)));
      a_result_slot : assert (!tag_quad_valid_s3 || ((tag_quad_slot_s3 >> SLOT_W) == '0));
      a_result_line : assert (!tag_quad_valid_s3 || (line_tag_q[result_slot] == look_value_s3));
      a_result_wait_named :
      assert (!tag_quad_valid_s3 || !tag_quad_wait_s3 ||
              ((result_ahead != '0) && (result_ahead <= FETCH_SEQ_W'(queue_count_q)) &&
               (queue_q[result_ahead[SLOT_W-1:0]-SLOT_W'(1)] == result_slot)) ||
              ((result_ahead == '0) && last_release_q && (last_release_slot_q == result_slot)));
      a_result_ready : assert (!tag_quad_valid_s3 || tag_quad_wait_s3 || !queued[result_slot]);
    end
  end


  // ---------------------------------------------------------------------------
  // Victim order
  // ---------------------------------------------------------------------------
  // Lines free of fills and samples, less the line that the allocating stage
  // takes or hits, one cycle before the victim register shows its choice
  localparam int unsigned AGE_W = 3;

  logic [SLICE_LINES-1:0]            candidate;
  logic [SLICE_LINES-1:0]            candidate_q;
  logic [SLICE_LINES-1:0][AGE_W-1:0] candidate_age_q;
  logic                              candidate_known_q;
  logic                              victim_order_ok;
  logic                              victim_none_ok;

  always_comb begin
    for (int line = 0; line < SLICE_LINES; line++) begin
      candidate[line] = !queued[line] && (pending_now[line] == '0) &&
          !(u_tag.alloc ? (u_tag.victim_q == SLOT_W'(line)) : u_tag.hit_lines[line]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q       <= '0;
      candidate_age_q   <= '0;
      candidate_known_q <= 1'b0;
    end else begin
      candidate_q       <= candidate;
      candidate_age_q   <= u_tag.age_q;
      candidate_known_q <= 1'b1;
    end
  end

  always_comb begin
    victim_order_ok = candidate_q[u_tag.victim_q];
    victim_none_ok  = (candidate_q == '0);
    for (int line = 0; line < SLICE_LINES; line++) begin
      if (candidate_q[line] &&
          ((candidate_age_q[line] > candidate_age_q[u_tag.victim_q]) ||
           ((candidate_age_q[line] == candidate_age_q[u_tag.victim_q]) &&
            (SLOT_W'(line) < u_tag.victim_q)))) begin
        victim_order_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && candidate_known_q) begin
      a_victim_oldest : assert (!u_tag.victim_valid_q || victim_order_ok);
      a_victim_none : assert (u_tag.victim_valid_q || victim_none_ok);
    end
    if (rst_n) begin
      a_age_touched : assert (!tag_quad_valid_s3 || (u_tag.age_q[result_slot] == '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that close the induction
  // ---------------------------------------------------------------------------
  // The shadow state and the design state agree entry by entry, which makes
  // every property above inductive.
  localparam int unsigned ORDER_PTR_W = (SLICE_LINES > 1) ? $clog2(SLICE_LINES) : 1;
  localparam int unsigned ORDER_RAM_DEPTH = 16;

  localparam int unsigned SUM_W = PENDING_W + SLOT_W + 1;

  logic [SUM_W-1:0] pending_sum;
  logic [SUM_W-1:0] pipeline_uses;

  always_comb begin
    pending_sum = '0;
    for (int line = 0; line < SLICE_LINES; line++) begin
      pending_sum = pending_sum + SUM_W'(pending_now[line]);
    end
    pipeline_uses = (look_valid_s1 ? SUM_W'(pixel_uses(look_pixels_s1)) : '0) +
        (look_valid_s2 ? SUM_W'(pixel_uses(look_pixels_s2)) : '0);
  end

  always_comb begin
    if (rst_n) begin
      i_stage_s1 :
      assert ((u_tag.valid_s1 == look_valid_s1) && (u_tag.line_s1 == LINE_ADDR_W'(look_value_s1)) &&
              (u_tag.pixels_s1 == look_pixels_s1) && (u_tag.entry_s1 == look_entry_s1));
      i_stage_s2 :
      assert ((u_tag.valid_s2 == look_valid_s2) && (u_tag.line_s2 == LINE_ADDR_W'(look_value_s2)) &&
              (u_tag.pixels_s2 == look_pixels_s2) && (u_tag.entry_s2 == look_entry_s2));
      i_outstanding : assert (SUM_W'(outstanding_q) == pending_sum + pipeline_uses);
      i_outstanding_limit : assert (outstanding_q <= PENDING_W'(PENDING_LIMIT));
      i_valid : assert (u_tag.valid_q == line_valid_q);
      i_used : assert ((line_valid_q & ~line_used_q) == '0);
      i_inflight : assert (u_tag.inflight_q == queued);
      i_alloc_count : assert (u_tag.alloc_count_q - released_q == FETCH_SEQ_W'(queue_count_q));
      i_queue_room : assert (queue_count_q <= QUEUE_W'(SLICE_LINES));
      i_victim :
      assert (!u_tag.victim_valid_q ||
              (!queued[u_tag.victim_q] && (pending_now[u_tag.victim_q] == '0)));
      i_victim_onehot : assert (u_tag.victim_lines_q == (SLICE_LINES'(1) << u_tag.victim_q));
      i_order_count : assert (u_fill.u_order_fifo.count == queue_count_q);
      if (!look_valid_s2) begin
        i_match_idle : assert (u_tag.match_s2 == '0);
      end
    end
  end

  for (genvar entry = 0; entry < SLICE_LINES; entry++) begin : g_entry
    always_comb begin
      if (rst_n && (QUEUE_W'(entry) < queue_count_q)) begin
        i_entry_number :
        assert (u_tag.needed_q[queue_q[entry]] == released_q + FETCH_SEQ_W'(entry + 1));
      end
    end
    for (genvar later = entry + 1; later < SLICE_LINES; later++) begin : g_later
      always_comb begin
        if (rst_n && (QUEUE_W'(later) < queue_count_q)) begin
          i_entry_distinct : assert (queue_q[entry] != queue_q[later]);
        end
      end
    end
  end

  // Order queue of the fill unit, in register or RAM storage
  if (SLICE_LINES < ORDER_RAM_DEPTH) begin : g_order_flops
    always_comb begin
      if (rst_n) begin
        i_order_pointers :
        assert (u_fill.u_order_fifo.g_flops.wr_ptr_q ==
                u_fill.u_order_fifo.g_flops.rd_ptr_q + ORDER_PTR_W'(queue_count_q));
      end
    end
    for (genvar entry = 0; entry < SLICE_LINES; entry++) begin : g_entry
      always_comb begin
        if (rst_n && (QUEUE_W'(entry) < queue_count_q)) begin
          i_entry_order :
          assert (u_fill.u_order_fifo.g_flops.slot_q[u_fill.u_order_fifo.g_flops.rd_ptr_q +
                                                      ORDER_PTR_W'(entry)] ==
                  FETCH_SLOT_W'(queue_q[entry]));
        end
      end
    end
  end else begin : g_order_ram
    // Entries sit in the head queue first, then in the read under way, then
    // in the RAM from its read pointer on
    logic [QUEUE_W-1:0] head_count;
    logic [QUEUE_W-1:0] ram_first;

    assign head_count = QUEUE_W'(u_fill.u_order_fifo.g_ram.head_count_q);
    assign ram_first  = head_count + QUEUE_W'(u_fill.u_order_fifo.g_ram.read_pending_q);

    always_comb begin
      if (rst_n) begin
        i_order_split :
        assert ((QUEUE_W + 1)'(ram_first) + (QUEUE_W + 1)'(u_fill.u_order_fifo.g_ram.ram_count_q) ==
                (QUEUE_W + 1)'(queue_count_q));
        i_head_room : assert (ram_first <= QUEUE_W'(2));
        i_head_pointers :
        assert (u_fill.u_order_fifo.g_ram.head_wr_ptr_q ==
                (u_fill.u_order_fifo.g_ram.head_rd_ptr_q ^ head_count[0]));
        // A release needs its entry at the head, which the RAM refills
        // within the beats of one fill
        i_head_refill :
        assert ((queue_count_q == '0) || (head_count != '0) ||
                u_fill.u_order_fifo.g_ram.read_pending_q);
        i_head_ready :
        assert ((queue_count_q == '0) || (u_fill.beat_q == '0) || (head_count != '0));
        i_ram_pointers :
        assert (u_fill.u_order_fifo.g_ram.ram_wr_ptr_q ==
                u_fill.u_order_fifo.g_ram.ram_rd_ptr_q +
                ORDER_PTR_W'(u_fill.u_order_fifo.g_ram.ram_count_q));
      end
    end
    for (genvar entry = 0; entry < SLICE_LINES; entry++) begin : g_entry
      always_comb begin
        if (rst_n && (QUEUE_W'(entry) < queue_count_q)) begin
          if (QUEUE_W'(entry) < head_count) begin
            i_entry_head :
            assert (u_fill.u_order_fifo.g_ram.head_slot_q[
                        u_fill.u_order_fifo.g_ram.head_rd_ptr_q ^ 1'(entry)] ==
                    FETCH_SLOT_W'(queue_q[entry]));
          end else if (QUEUE_W'(entry) < ram_first) begin
            i_entry_read :
            assert (u_fill.u_order_fifo.g_ram.ram_rd_data == FETCH_SLOT_W'(queue_q[entry]));
          end else begin
            i_entry_ram :
            assert (u_fill.u_order_fifo.g_ram.u_ram.mem[
                        u_fill.u_order_fifo.g_ram.ram_rd_ptr_q +
                        ORDER_PTR_W'(QUEUE_W'(entry) - ram_first)] ==
                    FETCH_SLOT_W'(queue_q[entry]));
          end
        end
      end
    end
  end

  // Per line
  for (genvar line = 0; line < SLICE_LINES; line++) begin : g_line
    always_comb begin
      if (rst_n) begin
        i_line_tag :
        assert (!line_used_q[line] || (u_tag.tag_q[line] == LINE_ADDR_W'(line_tag_q[line])));
        i_line_match :
        assert (!look_valid_s2 || ((u_tag.match_s2[line] && line_valid_q[line]) ==
                                   (line_valid_q[line] && (line_tag_q[line] == look_value_s2))));
        a_alloc_unique :
        assert (!tag_fill_alloc || !line_valid_q[line] ||
                (line_tag_q[line] != tag_fill_line[LINE_VALUES_W-1:0]));
        a_count_exact : assert (PENDING_W'(u_tag.count_q[line]) == pending_now[line]);
        a_count_floor : assert (!drop_lines[line] || (u_tag.count_q[line] != '0));
      end
    end
    for (genvar other = line + 1; other < SLICE_LINES; other++) begin : g_other
      always_comb begin
        if (rst_n) begin
          a_tags_unique :
          assert (!u_tag.valid_q[line] || !u_tag.valid_q[other] ||
                  (u_tag.tag_q[line] != u_tag.tag_q[other]));
        end
      end
    end
  end

endmodule
