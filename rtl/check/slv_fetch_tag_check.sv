// =============================================================================
// slv_fetch_tag_check.sv : line state and fill order assertions
// =============================================================================

module slv_fetch_tag_check
  import slv_pkg::*;
#(
    parameter int unsigned SLICE_LINES = 64,
    parameter int unsigned SLOT_W = 6,
    parameter int unsigned AGE_W = 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        frame_tag_invalidate,
    input logic                                        issue_tag_advance,
    input logic                                        issue_tag_valid,
    input logic [  LINE_ADDR_W-1:0]                    issue_tag_line,
    input logic [              3:0]                    issue_tag_pixels,
    input logic [FETCH_ENTRY_W-1:0]                    issue_tag_entry,
    input logic                                        valid_s1,
    input logic                                        valid_s2,
    input logic                                        alloc,
    input logic                                        lookup_s2,
    input logic [       SLOT_W-1:0]                    victim_q,
    input logic                                        victim_valid_q,
    input logic [  SLICE_LINES-1:0]                    victim_lines_q,
    input logic [  SLICE_LINES-1:0]                    hit_lines,
    input logic [  SLICE_LINES-1:0]                    valid_q,
    input logic [  SLICE_LINES-1:0][  LINE_ADDR_W-1:0] tag_q,
    input logic [  SLICE_LINES-1:0]                    inflight_q,
    input logic [  SLICE_LINES-1:0]                    drop_lines,
    input logic [  SLICE_LINES-1:0][FETCH_COUNT_W-1:0] count_q,
    input logic [  SLICE_LINES-1:0][        AGE_W-1:0] age_q,
    input logic [              2:0]                    uses,
    input logic                                        tag_quad_valid_s3,
    input logic [ FETCH_SLOT_W-1:0]                    tag_quad_slot_s3,
    input logic                                        tag_quad_wait_s3,
    input logic [  FETCH_SEQ_W-1:0]                    tag_quad_needed_s3,
    input logic [              3:0]                    tag_quad_pixels_s3,
    input logic [FETCH_ENTRY_W-1:0]                    tag_quad_entry_s3,
    input logic                                        tag_fill_alloc,
    input logic [  LINE_ADDR_W-1:0]                    tag_fill_line,
    input logic [ FETCH_SLOT_W-1:0]                    tag_fill_slot,
    input logic                                        fill_tag_release,
    input logic [ FETCH_SLOT_W-1:0]                    fill_tag_release_slot,
    input logic                                        fill_tag_release_error,
    input logic [              3:0]                    exit_tag_drop,
    input logic [              3:0][ FETCH_SLOT_W-1:0] exit_tag_slot,
    input logic [  FETCH_SEQ_W-1:0]                    tag_exit_released,
    input logic                                        tag_fills_idle,
    input logic [  FETCH_SEQ_W-1:0]                    alloc_count_q,
    input logic [  FETCH_SEQ_W-1:0]                    release_count_q
);

  localparam int unsigned PENDING_W = FETCH_COUNT_W + 1;

  function automatic logic [2:0] pixel_uses(input logic [3:0] pixels);
    return 3'(pixels[0]) + 3'(pixels[1]) + 3'(pixels[2]) + 3'(pixels[3]);
  endfunction

  // ---------------------------------------------------------------------------
  // Fills seen at the ports
  // ---------------------------------------------------------------------------
  logic [     SLOT_W-1:0]                  alloc_slot;
  logic [     SLOT_W-1:0]                  release_slot;
  logic [FETCH_SEQ_W-1:0]                  allocs_q;
  logic [FETCH_SEQ_W-1:0]                  releases_q;
  logic [SLICE_LINES-1:0]                  line_inflight_q;
  logic [SLICE_LINES-1:0][FETCH_SEQ_W-1:0] fill_number_q;
  logic                                    last_release_q;
  logic [     SLOT_W-1:0]                  last_release_slot_q;

  assign alloc_slot   = tag_fill_slot[SLOT_W-1:0];
  assign release_slot = fill_tag_release_slot[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocs_q            <= '0;
      releases_q          <= '0;
      line_inflight_q     <= '0;
      fill_number_q       <= '0;
      last_release_q      <= 1'b0;
      last_release_slot_q <= '0;
    end else begin
      allocs_q            <= allocs_q + FETCH_SEQ_W'(tag_fill_alloc);
      releases_q          <= releases_q + FETCH_SEQ_W'(fill_tag_release);
      last_release_q      <= fill_tag_release;
      last_release_slot_q <= release_slot;
      if (fill_tag_release) begin
        line_inflight_q[release_slot] <= 1'b0;
      end
      if (tag_fill_alloc) begin
        line_inflight_q[alloc_slot] <= 1'b1;
        fill_number_q[alloc_slot]   <= allocs_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line tags seen at the ports
  // ---------------------------------------------------------------------------
  logic [SLICE_LINES-1:0][LINE_ADDR_W-1:0] line_tag_q;
  logic [SLICE_LINES-1:0]                  line_valid_q;
  logic [SLICE_LINES-1:0]                  line_holds_fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      if (frame_tag_invalidate) begin
        line_valid_q <= '0;
      end else if (fill_tag_release && fill_tag_release_error) begin
        line_valid_q[release_slot] <= 1'b0;
      end
      if (tag_fill_alloc) begin
        line_valid_q[alloc_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_fill_alloc) begin
      line_tag_q[alloc_slot] <= tag_fill_line;
    end
  end

  always_comb begin
    for (int line = 0; line < SLICE_LINES; line++) begin
      line_holds_fill[line] = line_valid_q[line] && (line_tag_q[line] == tag_fill_line);
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups in the three stages
  // ---------------------------------------------------------------------------
  logic                     look_valid_s1;
  logic [  LINE_ADDR_W-1:0] look_line_s1;
  logic [              3:0] look_pixels_s1;
  logic [FETCH_ENTRY_W-1:0] look_entry_s1;
  logic                     look_valid_s2;
  logic [  LINE_ADDR_W-1:0] look_line_s2;
  logic [              3:0] look_pixels_s2;
  logic [FETCH_ENTRY_W-1:0] look_entry_s2;
  logic                     look_valid_s3;
  logic [  LINE_ADDR_W-1:0] look_line_s3;
  logic [              3:0] look_pixels_s3;
  logic [FETCH_ENTRY_W-1:0] look_entry_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_s1 <= 1'b0;
      look_valid_s2 <= 1'b0;
      look_valid_s3 <= 1'b0;
    end else begin
      look_valid_s3 <= issue_tag_advance && look_valid_s2;
      if (issue_tag_advance) begin
        look_valid_s1 <= issue_tag_valid;
        look_valid_s2 <= look_valid_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_tag_advance) begin
      look_line_s1   <= issue_tag_line;
      look_pixels_s1 <= issue_tag_pixels;
      look_entry_s1  <= issue_tag_entry;
      look_line_s2   <= look_line_s1;
      look_pixels_s2 <= look_pixels_s1;
      look_entry_s2  <= look_entry_s1;
      look_line_s3   <= look_line_s2;
      look_pixels_s3 <= look_pixels_s2;
      look_entry_s3  <= look_entry_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel uses owed by each line
  // ---------------------------------------------------------------------------
  // Uses reported by the results less the drops, each drop counted even where
  // two of one sample name the same line.
  logic [SLICE_LINES-1:0][PENDING_W-1:0] pending_q;
  logic [SLICE_LINES-1:0][PENDING_W-1:0] pending_now;
  logic [SLICE_LINES-1:0][PENDING_W-1:0] pending_next;
  logic [     SLOT_W-1:0]                result_slot;

  assign result_slot = tag_quad_slot_s3[SLOT_W-1:0];

  always_comb begin
    pending_now = pending_q;
    if (tag_quad_valid_s3) begin
      pending_now[result_slot] = pending_q[result_slot] +
          PENDING_W'(pixel_uses(tag_quad_pixels_s3));
    end
    pending_next = pending_now;
    for (int texel = 0; texel < 4; texel++) begin
      if (exit_tag_drop[texel]) begin
        pending_next[exit_tag_slot[texel][SLOT_W-1:0]] =
            pending_next[exit_tag_slot[texel][SLOT_W-1:0]] - PENDING_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Tags held twice
  // ---------------------------------------------------------------------------
  logic tag_repeated;

  always_comb begin
    tag_repeated = 1'b0;
    for (int line = 0; line < SLICE_LINES; line++) begin
      for (int other = line + 1; other < SLICE_LINES; other++) begin
        if (valid_q[line] && valid_q[other] && (tag_q[line] == tag_q[other])) begin
          tag_repeated = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> victim_valid_q && (count_q[victim_q] == '0) && !inflight_q[victim_q])
  else
    $error("%m: line %0d refilled with count %0d or a fill in flight", victim_q, count_q[victim_q]);

  a_alloc_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_fill_alloc |-> look_valid_s2 && (tag_fill_line == look_line_s2))
  else $error("%m: line %0h allocated without its lookup in stage 2", $sampled(tag_fill_line));

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_fill_alloc |-> (32'(tag_fill_slot) < SLICE_LINES))
  else $error("%m: line %0d allocated past the slice", $sampled(tag_fill_slot));

  a_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fill_alloc |-> (line_holds_fill == '0))
  else $error("%m: address %0h allocated while a valid line holds it", $sampled(tag_fill_line));

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_repeated)
  else $error("%m: two valid lines hold the same address");

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s2 |-> $onehot0(hit_lines))
  else $error("%m: a line is held twice");

  a_invalidate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_tag_invalidate |-> !valid_s1 && !valid_s2)
  else $error("%m: tags dropped under a lookup");

  // ---------------------------------------------------------------------------
  // Victim order
  // ---------------------------------------------------------------------------
  // Lines that may become the victim, taken one cycle before the victim
  // register shows its choice, with their ages and the oldest of them
  logic [SLICE_LINES-1:0]            candidate;
  logic [      AGE_W-1:0]            candidate_oldest;
  logic [SLICE_LINES-1:0]            candidate_q;
  logic [SLICE_LINES-1:0][AGE_W-1:0] candidate_age_q;
  logic [      AGE_W-1:0]            candidate_oldest_q;
  logic                              victim_order_ok;

  always_comb begin
    candidate_oldest = '0;
    for (int line = 0; line < SLICE_LINES; line++) begin
      candidate[line] = (count_q[line] == '0) && !inflight_q[line] &&
          !(alloc ? (32'(victim_q) == line) : hit_lines[line]);
      if (candidate[line] && (age_q[line] > candidate_oldest)) begin
        candidate_oldest = age_q[line];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q        <= '0;
      candidate_age_q    <= '0;
      candidate_oldest_q <= '0;
    end else begin
      candidate_q        <= candidate;
      candidate_age_q    <= age_q;
      candidate_oldest_q <= candidate_oldest;
    end
  end

  // The victim is the lowest line of the oldest age, or none is ready
  always_comb begin
    victim_order_ok = candidate_q[victim_q] && (candidate_age_q[victim_q] == candidate_oldest_q);
    for (int line = 0; line < SLICE_LINES; line++) begin
      if ((line < 32'(victim_q)) && candidate_q[line] &&
          (candidate_age_q[line] == candidate_oldest_q)) begin
        victim_order_ok = 1'b0;
      end
    end
  end

  a_victim_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) victim_valid_q |-> victim_order_ok)
  else $error("%m: victim %0d is not the lowest free line of the oldest age", victim_q);

  a_victim_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_lines_q == (SLICE_LINES'(1) << victim_q))
  else $error("%m: one-hot victim %h disagrees with victim %0d", victim_lines_q, victim_q);

  a_victim_none :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_valid_q |-> (candidate_q == '0))
  else $error("%m: no victim while a line was free");

  a_age_touched :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_quad_valid_s3 |-> (age_q[tag_quad_slot_s3[SLOT_W-1:0]] == '0))
  else $error("%m: line %0d looked up and not made youngest", $sampled(tag_quad_slot_s3));

  for (genvar line = 0; line < SLICE_LINES; line++) begin : g_age
    a_age_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        (age_q[line] == '0) || (age_q[line] == candidate_age_q[line]) ||
        ((age_q[line] == candidate_age_q[line] + AGE_W'(1)) && (candidate_age_q[line] != '1)))
    else
      $error("%m: age of line %0d moved from %0d to %0d", line, candidate_age_q[line], age_q[line]);
  end

  // ---------------------------------------------------------------------------
  // Fills are released exactly once and in allocation order
  // ---------------------------------------------------------------------------
  a_release_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_tag_release |-> inflight_q[release_slot] && line_inflight_q[release_slot])
  else $error("%m: line %0d released with no fill in flight", fill_tag_release_slot);

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_tag_release |-> (fill_number_q[release_slot] == releases_q))
  else
    $error(
        "%m: fill %0d released out of order at %0d",
        $sampled(
            fill_number_q[release_slot]
        ),
        $sampled(
            releases_q
        )
    );

  a_release_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) fill_tag_release |-> (alloc_count_q != release_count_q))
  else $error("%m: release with no fill outstanding");

  a_released_count :
  assert property (@(posedge clk) disable iff (!rst_n) tag_exit_released == releases_q)
  else
    $error(
        "%m: release count %0d after %0d releases",
        $sampled(
            tag_exit_released
        ),
        $sampled(
            releases_q
        )
    );

  a_fills_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fills_idle == (allocs_q == releases_q))
  else
    $error(
        "%m: idle is %b with %0d fills in flight",
        $sampled(
            tag_fills_idle
        ),
        $sampled(
            allocs_q - releases_q
        )
    );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) tag_quad_valid_s3 == look_valid_s3)
  else
    $error(
        "%m: result valid %b for lookup valid %b",
        $sampled(
            tag_quad_valid_s3
        ),
        $sampled(
            look_valid_s3
        )
    );

  a_result_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_quad_valid_s3 |-> (tag_quad_pixels_s3 == look_pixels_s3)
                            && (tag_quad_entry_s3 == look_entry_s3))
  else $error("%m: result carries the pixels or entry of another lookup");

  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_quad_valid_s3 |-> (32'(tag_quad_slot_s3) < SLICE_LINES))
  else $error("%m: result names line %0d past the slice", $sampled(tag_quad_slot_s3));

  a_result_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_quad_valid_s3 |-> (line_tag_q[result_slot] == look_line_s3))
  else
    $error(
        "%m: result names line %0d holding %0h, looked up %0h",
        $sampled(
            result_slot
        ),
        $sampled(
            line_tag_q[result_slot]
        ),
        $sampled(
            look_line_s3
        )
    );

  // A wait names the fill in flight for its own line, or the one released
  // in the cycle that moved the result into stage 3.
  a_result_wait_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_quad_valid_s3 && tag_quad_wait_s3
      |-> (line_inflight_q[result_slot]
           && (fill_number_q[result_slot] + FETCH_SEQ_W'(1) == tag_quad_needed_s3)
           && (tag_quad_needed_s3 - releases_q != '0)
           && (tag_quad_needed_s3 - releases_q <= allocs_q - releases_q))
          || (last_release_q && (last_release_slot_q == result_slot)
              && (tag_quad_needed_s3 == releases_q)))
  else
    $error(
        "%m: wait for fill %0d on line %0d, %0d of %0d released",
        $sampled(
            tag_quad_needed_s3
        ),
        $sampled(
            result_slot
        ),
        $sampled(
            releases_q
        ),
        $sampled(
            allocs_q
        )
    );

  a_result_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_quad_valid_s3 && !tag_quad_wait_s3 |-> !line_inflight_q[result_slot])
  else $error("%m: ready result on line %0d with its fill in flight", $sampled(result_slot));

  // ---------------------------------------------------------------------------
  // Pending counts
  // ---------------------------------------------------------------------------
  // The lines are checked as vectors, one assertion each, because a property
  // per line costs the simulator far more than the comparison itself. The
  // first failing line is named.
  logic [SLICE_LINES-1:0] count_wrong;
  logic [SLICE_LINES-1:0] count_below_zero;
  logic [SLICE_LINES-1:0] count_wraps;
  logic [     SLOT_W-1:0] wrong_line;
  logic [     SLOT_W-1:0] below_zero_line;
  logic [     SLOT_W-1:0] wraps_line;

  always_comb begin
    wrong_line      = '0;
    below_zero_line = '0;
    wraps_line      = '0;
    for (int line = SLICE_LINES - 1; line >= 0; line--) begin
      count_wrong[line] = PENDING_W'(count_q[line]) != pending_now[line];
      count_below_zero[line] = drop_lines[line] && (count_q[line] == '0);
      count_wraps[line] = lookup_s2 && hit_lines[line]
          && (32'(count_q[line]) + 32'(uses) >= 2 ** FETCH_COUNT_W);
      if (count_wrong[line] !== 1'b0) wrong_line = SLOT_W'(line);
      if (count_below_zero[line] !== 1'b0) below_zero_line = SLOT_W'(line);
      if (count_wraps[line] !== 1'b0) wraps_line = SLOT_W'(line);
    end
  end

  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) count_wrong == '0)
  else
    $error(
        "%m: count of line %0d is %0d, results less drops %0d",
        $sampled(
            wrong_line
        ),
        $sampled(
            count_q[wrong_line]
        ),
        $sampled(
            pending_now[wrong_line]
        )
    );

  a_count_floor :
  assert property (@(posedge clk) disable iff (!rst_n) count_below_zero == '0)
  else $error("%m: count of line %0d below zero", $sampled(below_zero_line));

  a_count_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) count_wraps == '0)
  else $error("%m: count of line %0d wraps", $sampled(wraps_line));

endmodule

bind slv_fetch_tag slv_fetch_tag_check #(
    .SLICE_LINES(SLICE_LINES),
    .SLOT_W     (SLOT_W),
    .AGE_W      (AGE_W)
) u_fetch_tag_check (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .frame_tag_invalidate  (frame_tag_invalidate),
    .issue_tag_advance     (issue_tag_advance),
    .issue_tag_valid       (issue_tag_valid),
    .issue_tag_line        (issue_tag_line),
    .issue_tag_pixels      (issue_tag_pixels),
    .issue_tag_entry       (issue_tag_entry),
    .valid_s1              (valid_s1),
    .valid_s2              (valid_s2),
    .alloc                 (alloc),
    .lookup_s2             (lookup_s2),
    .victim_q              (victim_q),
    .victim_valid_q        (victim_valid_q),
    .victim_lines_q        (victim_lines_q),
    .hit_lines             (hit_lines),
    .valid_q               (valid_q),
    .tag_q                 (tag_q),
    .inflight_q            (inflight_q),
    .drop_lines            (drop_lines),
    .count_q               (count_q),
    .age_q                 (age_q),
    .uses                  (uses),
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
    .tag_fills_idle        (tag_fills_idle),
    .alloc_count_q         (alloc_count_q),
    .release_count_q       (release_count_q)
);
