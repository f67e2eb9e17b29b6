// =============================================================================
// slv_fetch_tag.sv : tag pipeline and line state of one slice
// =============================================================================

module slv_fetch_tag
  import slv_pkg::*;
#(
    parameter int unsigned SLICE_LINES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic frame_tag_invalidate,

    // Lookups, one line per clock
    input  logic                     issue_tag_advance,
    input  logic                     issue_tag_valid,
    input  logic [  LINE_ADDR_W-1:0] issue_tag_line,
    input  logic [              3:0] issue_tag_pixels,
    input  logic [FETCH_ENTRY_W-1:0] issue_tag_entry,
    output logic                     tag_issue_stall,
    output logic                     tag_issue_busy,

    // Lookup results
    output logic                     tag_quad_valid_s3,
    output logic [ FETCH_SLOT_W-1:0] tag_quad_slot_s3,
    output logic                     tag_quad_wait_s3,
    output logic [  FETCH_SEQ_W-1:0] tag_quad_needed_s3,
    output logic [              3:0] tag_quad_pixels_s3,
    output logic [FETCH_ENTRY_W-1:0] tag_quad_entry_s3,

    // Misses
    output logic                    tag_fill_alloc,
    output logic [ LINE_ADDR_W-1:0] tag_fill_line,
    output logic [FETCH_SLOT_W-1:0] tag_fill_slot,

    // Fill releases in request order
    input logic                    fill_tag_release,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FETCH_SLOT_W-1:0] fill_tag_release_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    fill_tag_release_error,

    // Samples leaving after their bank read
    input logic [3:0]                   exit_tag_drop,
    input logic [3:0][FETCH_SLOT_W-1:0] exit_tag_slot,

    output logic [FETCH_SEQ_W-1:0] tag_exit_released,
    output logic [SLICE_LINES-1:0] tag_slice_zero,
    output logic                   tag_fills_idle
);

  localparam int unsigned SLOT_W = $clog2(SLICE_LINES);
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (SLICE_LINES + GROUP - 1) / GROUP;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned AGES = 2 ** AGE_W;
  localparam int unsigned AGE_TICK = (SLICE_LINES / AGES > 1) ? SLICE_LINES / AGES : 1;
  localparam int unsigned TICK_W = (AGE_TICK > 1) ? $clog2(AGE_TICK) : 1;

  typedef logic [SLICE_LINES-1:0] line_set_t;
  typedef logic [SLICE_LINES-1:0][AGE_W-1:0] line_ages_t;

  // Lowest set bit, found per group of 16 lines to keep the tree shallow
  function automatic logic [SLOT_W:0] first_set(input line_set_t lines);
    logic [GROUPS*GROUP-1:0] padded;
    logic [      GROUPS-1:0] group_any;
    logic [       GROUP-1:0] group_bits;
    logic [        SLOT_W:0] group_index;
    logic [        SLOT_W:0] bit_index;
    padded                  = '0;
    padded[SLICE_LINES-1:0] = lines;
    group_index             = '0;
    bit_index               = '0;
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = (padded[group*GROUP+:GROUP] != '0);
    end
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        group_index = (SLOT_W + 1)'(group * GROUP);
      end
    end
    group_bits = padded[group_index[SLOT_W-1:0]+:GROUP];
    for (int index = GROUP - 1; index >= 0; index--) begin
      if (group_bits[index]) begin
        bit_index = (SLOT_W + 1)'(index);
      end
    end
    return {group_any != '0, SLOT_W'(group_index + bit_index)};
  endfunction

  // Lowest line of the oldest age present in the set
  function automatic logic [SLOT_W:0] oldest_first(input line_set_t lines, input line_ages_t ages);
    logic      [ AGES-1:0] age_any;
    logic      [AGE_W-1:0] oldest;
    line_set_t             chosen;
    for (int age = 0; age < AGES; age++) begin
      age_any[age] = 1'b0;
      for (int line = 0; line < SLICE_LINES; line++) begin
        age_any[age] = age_any[age] | (lines[line] && (ages[line] == AGE_W'(age)));
      end
    end
    oldest = '0;
    for (int age = 0; age < AGES; age++) begin
      if (age_any[age]) begin
        oldest = AGE_W'(age);
      end
    end
    for (int line = 0; line < SLICE_LINES; line++) begin
      chosen[line] = lines[line] && (ages[line] == oldest);
    end
    return first_set(chosen);
  endfunction

  function automatic logic [SLOT_W-1:0] encode(input line_set_t lines);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int line = 0; line < SLICE_LINES; line++) begin
      if (lines[line]) begin
        index = index | SLOT_W'(line);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  logic       [SLICE_LINES-1:0][  LINE_ADDR_W-1:0] tag_q;
  line_set_t                                       valid_q;
  line_set_t                                       inflight_q;
  line_set_t                                       zero_q;
  line_ages_t                                      age_q;
  logic       [     TICK_W-1:0]                    tick_count_q;
  logic       [SLICE_LINES-1:0][  FETCH_SEQ_W-1:0] needed_q;
  logic       [SLICE_LINES-1:0][FETCH_COUNT_W-1:0] count_q;
  logic       [     SLOT_W-1:0]                    victim_q;
  line_set_t                                       victim_lines_q;
  logic                                            victim_valid_q;
  logic       [FETCH_SEQ_W-1:0]                    alloc_count_q;
  logic       [FETCH_SEQ_W-1:0]                    release_count_q;
  logic                                            advance;

  assign advance = issue_tag_advance;

  // ---------------------------------------------------------------------------
  // Stage 1: compare with every tag
  // ---------------------------------------------------------------------------
  logic                          valid_s1;
  logic      [  LINE_ADDR_W-1:0] line_s1;
  logic      [              3:0] pixels_s1;
  logic      [FETCH_ENTRY_W-1:0] entry_s1;
  line_set_t                     match_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      line_s1   <= '0;
      pixels_s1 <= '0;
      entry_s1  <= '0;
    end else if (advance) begin
      valid_s1  <= issue_tag_valid;
      line_s1   <= issue_tag_line;
      pixels_s1 <= issue_tag_pixels;
      entry_s1  <= issue_tag_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: hit reduction, allocation and counts
  // ---------------------------------------------------------------------------
  logic                          valid_s2;
  logic      [  LINE_ADDR_W-1:0] line_s2;
  logic      [              3:0] pixels_s2;
  logic      [FETCH_ENTRY_W-1:0] entry_s2;
  line_set_t                     match_s2;
  line_set_t                     hit_lines;
  logic                          hit;
  logic      [       SLOT_W-1:0] slot_s2;
  logic                          lookup_s2;
  logic                          alloc;
  line_set_t                     alloc_lines;
  line_set_t                     slot_lines;
  logic                          hit_inflight;
  logic      [  FETCH_SEQ_W-1:0] hit_needed;
  logic      [              2:0] uses;

  assign hit_lines = match_s2 & valid_q;
  assign hit       = (hit_lines != '0);
  assign slot_s2   = hit ? encode(hit_lines) : victim_q;
  assign lookup_s2 = advance && valid_s2;
  assign alloc     = lookup_s2 && !hit;
  assign uses      = 3'(pixels_s2[0]) + 3'(pixels_s2[1]) + 3'(pixels_s2[2]) + 3'(pixels_s2[3]);

  always_comb begin
    alloc_lines         = alloc ? victim_lines_q : '0;
    slot_lines          = '0;
    slot_lines[slot_s2] = 1'b1;
  end

  // A line allocated by stage 2 in this cycle is not yet in the tag array, so
  // stage 1 takes it from stage 2, and drops any stale match on the victim.
  always_comb begin
    match_s1 = '0;
    for (int line = 0; line < SLICE_LINES; line++) begin
      match_s1[line] = valid_q[line] && (tag_q[line] == line_s1) && !alloc_lines[line];
    end
    if (valid_s2 && (line_s2 == line_s1)) begin
      match_s1 = match_s1 | slot_lines;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      line_s2   <= '0;
      pixels_s2 <= '0;
      entry_s2  <= '0;
      match_s2  <= '0;
    end else if (advance) begin
      valid_s2  <= valid_s1;
      line_s2   <= line_s1;
      pixels_s2 <= pixels_s1;
      entry_s2  <= entry_s1;
      match_s2  <= valid_s1 ? match_s1 : '0;
    end
  end

  always_comb begin
    hit_inflight = 1'b0;
    hit_needed   = '0;
    for (int line = 0; line < SLICE_LINES; line++) begin
      if (hit_lines[line]) begin
        hit_inflight = hit_inflight | inflight_q[line];
        hit_needed   = hit_needed | needed_q[line];
      end
    end
  end

  // Stall on any lookup while no victim is ready, hit or not, so the stall
  // comes from registers alone.
  assign tag_issue_stall = valid_s2 && !victim_valid_q;
  assign tag_issue_busy  = valid_s1 || valid_s2;

  // ---------------------------------------------------------------------------
  // Victim preselection
  // ---------------------------------------------------------------------------
  // The victim is the free line that has gone longest without a lookup. Age is
  // counted in fills, one step per AGE_TICK fills, and saturates, so a slice
  // that only hits keeps its order.
  line_set_t            free_lines;
  logic      [SLOT_W:0] first_untouched;
  logic      [SLOT_W:0] first_other;
  logic      [SLOT_W:0] victim_next;
  line_set_t            victim_next_lines;
  logic                 age_tick;

  always_comb begin
    for (int line = 0; line < SLICE_LINES; line++) begin
      free_lines[line] = !inflight_q[line] && (count_q[line] == '0);
    end
  end

  // A line hit in stage 2 is skipped even while the stage is held, so that
  // the advance stays out of the age comparison.
  assign first_untouched = oldest_first(free_lines & ~hit_lines, age_q);
  assign first_other     = oldest_first(free_lines & ~victim_lines_q, age_q);
  assign victim_next     = alloc ? first_other : first_untouched;

  // The victim is also kept one-hot, so that no decoder of victim_q leads the
  // age comparison or the allocation.
  always_comb begin
    victim_next_lines                          = '0;
    victim_next_lines[victim_next[SLOT_W-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_valid_q <= 1'b0;
      victim_q       <= '0;
      victim_lines_q <= line_set_t'(1);
    end else begin
      victim_valid_q <= victim_next[SLOT_W];
      victim_q       <= victim_next[SLOT_W-1:0];
      victim_lines_q <= victim_next_lines;
    end
  end

  // Age step every AGE_TICK fills
  assign age_tick = alloc && (tick_count_q == TICK_W'(AGE_TICK - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else if (alloc) begin
      tick_count_q <= age_tick ? '0 : tick_count_q + TICK_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Tags, fills and pending counts
  // ---------------------------------------------------------------------------
  line_set_t release_lines;
  line_set_t drop_lines;

  always_comb begin
    release_lines = '0;
    drop_lines    = '0;
    if (fill_tag_release) begin
      release_lines[fill_tag_release_slot[SLOT_W-1:0]] = 1'b1;
    end
    for (int texel = 0; texel < 4; texel++) begin
      if (exit_tag_drop[texel]) begin
        drop_lines[exit_tag_slot[texel][SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      tag_q[victim_q]    <= line_s2;
      needed_q[victim_q] <= alloc_count_q + FETCH_SEQ_W'(1);
    end
  end

  for (genvar line = 0; line < SLICE_LINES; line++) begin : g_line
    logic                     touch;
    logic [FETCH_COUNT_W-1:0] count_add;

    assign touch     = lookup_s2 && (hit ? hit_lines[line] : alloc_lines[line]);
    assign count_add = touch ? FETCH_COUNT_W'(uses) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[line] <= 1'b0;
      end else if (frame_tag_invalidate || alloc_lines[line] ||
                   (release_lines[line] && fill_tag_release_error)) begin
        valid_q[line] <= alloc_lines[line];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[line] <= 1'b0;
      end else if (alloc_lines[line] || release_lines[line]) begin
        inflight_q[line] <= alloc_lines[line];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        zero_q[line] <= 1'b0;
      end else if (alloc_lines[line] || release_lines[line]) begin
        zero_q[line] <= !alloc_lines[line] && fill_tag_release_error;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[line] <= '0;
      end else if (touch || drop_lines[line]) begin
        count_q[line] <= count_q[line] + count_add - FETCH_COUNT_W'(drop_lines[line]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[line] <= '0;
      end else if (touch || (age_tick && (age_q[line] != AGE_W'(AGES - 1)))) begin
        age_q[line] <= touch ? '0 : age_q[line] + AGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
    end else if (alloc) begin
      alloc_count_q <= alloc_count_q + FETCH_SEQ_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= '0;
    end else if (fill_tag_release) begin
      release_count_q <= release_count_q + FETCH_SEQ_W'(1);
    end
  end

  assign tag_fill_alloc    = alloc;
  assign tag_fill_line     = line_s2;
  assign tag_fill_slot     = FETCH_SLOT_W'(victim_q);
  assign tag_exit_released = release_count_q;
  assign tag_slice_zero    = zero_q;
  assign tag_fills_idle    = (alloc_count_q == release_count_q);

  // ---------------------------------------------------------------------------
  // Stage 3: result to the quad
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_quad_valid_s3 <= 1'b0;
    end else begin
      tag_quad_valid_s3 <= lookup_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_quad_slot_s3   <= '0;
      tag_quad_wait_s3   <= 1'b0;
      tag_quad_needed_s3 <= '0;
      tag_quad_pixels_s3 <= '0;
      tag_quad_entry_s3  <= '0;
    end else if (lookup_s2) begin
      tag_quad_slot_s3   <= FETCH_SLOT_W'(slot_s2);
      tag_quad_wait_s3   <= !hit || hit_inflight;
      tag_quad_needed_s3 <= hit ? hit_needed : alloc_count_q + FETCH_SEQ_W'(1);
      tag_quad_pixels_s3 <= pixels_s2;
      tag_quad_entry_s3  <= entry_s2;
    end
  end

endmodule
