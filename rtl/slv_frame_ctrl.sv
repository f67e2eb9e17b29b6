// =============================================================================
// slv_frame_ctrl.sv : line tracking, take point, slices and pose window
// =============================================================================

module slv_frame_ctrl
  import slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input  logic            cdc_frame_enable,
    output logic            frame_cdc_take_req,
    input  logic            cdc_frame_take_done,
    input  logic            cdc_frame_take_valid,
    output logic            frame_cdc_running,
    input  slv_global_cfg_t cdc_frame_global,

    // Display timing
    input logic               disp_line_start,
    input logic [COORD_W-1:0] disp_line_index,

    // Pose port
    input  logic      pose_valid,
    output logic      pose_ready,
    input  slv_pose_t pose_data,

    // Slice setup
    output logic                    frame_setup_frame_start,
    input  logic                    setup_frame_frame_done,
    output logic                    frame_setup_slice_start,
    output logic      [SLICE_W-1:0] frame_setup_slice_index,
    output logic                    frame_setup_slice_bank,
    output slv_pose_t               frame_setup_slice_pose,
    input  logic                    setup_frame_slice_done,

    // Grid fetch
    output logic frame_grid_frame_start,

    // Eye pipelines
    output logic            frame_eye_running,
    output logic            frame_eye_size_hold,
    output logic            frame_eye_frame_start,
    output logic            frame_eye_frame_parity,
    output logic            frame_eye_abandon,
    input  logic [EYES-1:0] eye_frame_slice_done,
    input  logic [EYES-1:0] eye_frame_frame_done,

    // Events
    output logic frame_event_frame,
    output logic frame_event_late_pose,
    output logic frame_event_late_slice,
    output logic frame_event_timing_error
);

  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned OFFSET_W = CYCLE_W + 2;
  localparam int unsigned BACK_LINES_W = 5;
  localparam int unsigned BACK_LINES_LIMIT = (1 << BACK_LINES_W) - 1;
  localparam int unsigned SUM_W = COORD_W + 1;
  localparam int unsigned SLICE_SHIFT = $clog2(SLICE_ROWS);

  localparam slv_pose_t IDENTITY_POSE = '{
      orientation: '{x: FP32_ZERO, y: FP32_ZERO, z: FP32_ZERO, w: FP32_ONE},
      position: '{x: FP32_ZERO, y: FP32_ZERO, z: FP32_ZERO}
  };

  typedef logic signed [OFFSET_W-1:0] offset_t;

  typedef enum logic [1:0] {
    TAKE_IDLE    = 2'd0,
    TAKE_REQUEST = 2'd1,
    TAKE_START   = 2'd2,
    TAKE_WORK    = 2'd3
  } take_state_e;

  typedef enum logic {
    WINDOW_IDLE = 1'b0,
    WINDOW_BACK = 1'b1
  } window_state_e;

  // ---------------------------------------------------------------------------
  // Line length and V_TOTAL
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] line_cycles_q;
  logic [CYCLE_W-1:0] line_short_q;
  logic               line_short_load;
  logic               line_seen_q;
  logic               line_length_valid_q;
  logic [COORD_W-1:0] v_total_q;
  logic               v_total_pending_q;
  logic               take_apply_now;
  logic               take_apply_later;
  logic               size_hold_start;
  logic               immediate_take;
  logic               size_hold_q;
  logic               line_zero;

  assign line_zero = disp_line_start && (disp_line_index == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_cycles_q       <= '0;
      line_short_q        <= '0;
      line_seen_q         <= 1'b0;
      line_length_valid_q <= 1'b0;
    end else if (disp_line_start) begin
      line_cycles_q       <= CYCLE_W'(1);
      line_seen_q         <= 1'b1;
      line_length_valid_q <= line_seen_q;
      if (line_seen_q && line_short_load) begin
        line_short_q <= line_cycles_q;
      end
    end else if (line_cycles_q != '1) begin
      line_cycles_q <= line_cycles_q + 1'b1;
    end
  end

  // A running engine keeps the old V_TOTAL, whose lines last until line 0.
  // A take loads it when its copy completes, unless the held display height
  // shows that the line 0 after the take point is still to come.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_total_q         <= '0;
      v_total_pending_q <= 1'b0;
    end else if (take_apply_now) begin
      v_total_q         <= cdc_frame_global.v_total;
      v_total_pending_q <= 1'b0;
    end else if (take_apply_later) begin
      v_total_pending_q <= 1'b1;
    end else if (line_zero && v_total_pending_q) begin
      v_total_q         <= cdc_frame_global.v_total;
      v_total_pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Display height of the lines on the display
  // ---------------------------------------------------------------------------
  // A take at the take point holds the old height until line 0, because the
  // blanking lines before it still belong to the old frame. The hold starts
  // at the take point, before the take can replace the active copy.
  logic [COORD_W-1:0] line_height_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_hold_q <= 1'b0;
    end else if (size_hold_start) begin
      size_hold_q <= 1'b1;
    end else if (line_zero || immediate_take) begin
      size_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_height_q <= '0;
    end else if (!size_hold_q || line_zero) begin
      line_height_q <= cdc_frame_global.height;
    end
  end

  assign frame_eye_size_hold = size_hold_q;

  // ---------------------------------------------------------------------------
  // Shortest line
  // ---------------------------------------------------------------------------
  // Lines last N_S or N_S + 1 cycles. A line more than one cycle longer than
  // N_S is taken as new display timing and restarts the shortest length.
  assign line_short_load = !line_length_valid_q || (line_cycles_q < line_short_q) ||
      ({1'b0, line_cycles_q} > {1'b0, line_short_q} + 1'b1);

  // ---------------------------------------------------------------------------
  // Pose window placement
  // ---------------------------------------------------------------------------
  // A window that begins before its boundary's own line start is counted from
  // the start of the line it begins in, as if each line from there lasted N_S
  // cycles. A longer line then moves the opening one cycle early, never late.
  // The search stops at 31 lines back, fewer than the 32 between boundaries.
  window_state_e                    window_state_q;
  offset_t                          window_search_q;
  logic          [BACK_LINES_W-1:0] window_back_q;
  logic          [     CYCLE_W-1:0] window_offset_q;
  logic          [BACK_LINES_W-1:0] window_lines_q;
  logic                             window_search_short;

  assign window_search_short = window_search_q[OFFSET_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_state_q  <= WINDOW_IDLE;
      window_search_q <= '0;
      window_back_q   <= '0;
      window_offset_q <= '0;
      window_lines_q  <= '0;
    end else begin
      unique case (window_state_q)
        WINDOW_IDLE: begin
          if (disp_line_start && line_length_valid_q) begin
            window_state_q <= WINDOW_BACK;
            window_search_q <= offset_t'(cdc_frame_global.lead_cycles) -
                offset_t'(cdc_frame_global.pose_window);
            window_back_q <= '0;
          end
        end
        default: begin
          if (window_search_short && (32'(window_back_q) < BACK_LINES_LIMIT)) begin
            window_search_q <= window_search_q + offset_t'(line_short_q);
            window_back_q   <= window_back_q + 1'b1;
          end else begin
            window_state_q  <= WINDOW_IDLE;
            window_lines_q  <= window_back_q;
            window_offset_q <= window_search_short ? '0 : CYCLE_W'(window_search_q);
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Next line decode
  // ---------------------------------------------------------------------------
  // The line after each strobe is decoded ahead, so a boundary at LEAD_CYCLES 0
  // needs only an index compare in the strobe cycle. The window is due in the
  // line whose distance to the next boundary line is at most its lines back.
  // A take that completes decodes the next line again with the new copy, but
  // keeps the lines back and offset of the first decode.
  localparam int unsigned ROW_SLICE_W = COORD_W - SLICE_SHIFT + 1;

  typedef enum logic [2:0] {
    DECODE_IDLE   = 3'd0,
    DECODE_SUM    = 3'd1,
    DECODE_ROW    = 3'd2,
    DECODE_WINDOW = 3'd3,
    DECODE_CHECK  = 3'd4,
    DECODE_AGAIN  = 3'd5
  } decode_step_e;

  logic         [     COORD_W-1:0] next_line_q;
  decode_step_e                    decode_step_q;
  logic         [       SUM_W-1:0] boundary_sum_q;
  logic         [     COORD_W-1:0] boundary_row_q;
  logic         [     COORD_W-1:0] boundary_height_q;
  logic                            next_valid_q;
  logic                            next_boundary_q;
  logic         [     SLICE_W-1:0] next_boundary_slice_q;
  logic         [BACK_LINES_W-1:0] next_window_lines_q;
  logic         [     CYCLE_W-1:0] next_window_offset_q;
  logic                            next_window_due_q;
  logic                            next_window_exact_q;
  logic         [     SLICE_W-1:0] next_window_slice_q;
  logic         [     COORD_W-1:0] next_window_distance_q;
  logic                            line_predicted;
  logic                            take_done_ok;
  logic         [     SLICE_W-1:0] frame_slices;

  assign frame_slices = SLICE_W'(cdc_frame_global.height >> SLICE_SHIFT);

  // Display width, background, grid bases and eye poses belong to other units
  logic unused_global;

  assign unused_global = ^{cdc_frame_global.width, cdc_frame_global.background,
                           cdc_frame_global.grid_base, cdc_frame_global.eye_position};

  function automatic logic [SUM_W-1:0] wrap_line(logic [SUM_W-1:0] sum, logic [COORD_W-1:0] total);
    return (sum >= SUM_W'(total)) ? sum - SUM_W'(total) : sum;
  endfunction

  function automatic logic slice_line(logic [SUM_W-1:0] row, logic [COORD_W-1:0] height);
    return (row < SUM_W'(height)) && (row[SLICE_SHIFT-1:0] == '0);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_line_q            <= '0;
      decode_step_q          <= DECODE_IDLE;
      boundary_sum_q         <= '0;
      boundary_row_q         <= '0;
      boundary_height_q      <= '0;
      next_valid_q           <= 1'b0;
      next_boundary_q        <= 1'b0;
      next_boundary_slice_q  <= '0;
      next_window_lines_q    <= '0;
      next_window_offset_q   <= '0;
      next_window_due_q      <= 1'b0;
      next_window_exact_q    <= 1'b0;
      next_window_slice_q    <= '0;
      next_window_distance_q <= '0;
    end else if (disp_line_start) begin
      next_line_q   <= (32'(disp_line_index) + 1 >= 32'(v_total_q)) ? '0 : disp_line_index + 1'b1;
      decode_step_q <= DECODE_SUM;
      next_valid_q  <= 1'b0;
    end else if (take_done_ok) begin
      decode_step_q <= DECODE_AGAIN;
    end else if ((decode_step_q == DECODE_SUM) || (decode_step_q == DECODE_AGAIN)) begin
      boundary_sum_q <= SUM_W'(next_line_q) + SUM_W'(cdc_frame_global.lead_lines);
      if (decode_step_q == DECODE_SUM) begin
        next_window_lines_q  <= window_lines_q;
        next_window_offset_q <= window_offset_q;
      end
      decode_step_q <= DECODE_ROW;
    end else if (decode_step_q == DECODE_ROW) begin
      logic [  SUM_W-1:0] boundary_row;
      logic [COORD_W-1:0] boundary_height;
      boundary_row = wrap_line(boundary_sum_q, v_total_q);

      // A row after the next line 0 belongs to the next frame, whose height is
      // that of the active copy, while the display still shows the held one
      boundary_height = ((boundary_sum_q >= SUM_W'(v_total_q)) || (next_line_q == '0)) ?
          cdc_frame_global.height : line_height_q;
      boundary_row_q        <= COORD_W'(boundary_row);
      boundary_height_q     <= boundary_height;
      next_boundary_q       <= slice_line(boundary_row, boundary_height);
      next_boundary_slice_q <= SLICE_W'(boundary_row >> SLICE_SHIFT);
      next_valid_q          <= (next_line_q < v_total_q);
      decode_step_q         <= DECODE_WINDOW;
    end else if (decode_step_q == DECODE_WINDOW) begin
      logic [SLICE_SHIFT-1:0] slice_lines;
      logic [ROW_SLICE_W-1:0] upcoming_slice;
      logic [    COORD_W-1:0] frame_lines;
      slice_lines    = '0 - boundary_row_q[SLICE_SHIFT-1:0];
      upcoming_slice = ROW_SLICE_W'(boundary_row_q >> SLICE_SHIFT) + (slice_lines != '0);
      frame_lines    = v_total_q - boundary_row_q;

      // Lines to the next slice row of this frame, or else to row 0
      if (upcoming_slice < ROW_SLICE_W'(boundary_height_q >> SLICE_SHIFT)) begin
        next_window_due_q      <= (slice_lines <= next_window_lines_q);
        next_window_exact_q    <= (slice_lines == next_window_lines_q);
        next_window_slice_q    <= SLICE_W'(upcoming_slice);
        next_window_distance_q <= COORD_W'(slice_lines);
      end else begin
        next_window_due_q      <= (frame_lines <= COORD_W'(next_window_lines_q));
        next_window_exact_q    <= (frame_lines == COORD_W'(next_window_lines_q));
        next_window_slice_q    <= '0;
        next_window_distance_q <= frame_lines;
      end
      decode_step_q <= DECODE_CHECK;
    end else if (decode_step_q == DECODE_CHECK) begin
      decode_step_q <= DECODE_IDLE;
    end
  end

  assign line_predicted = disp_line_start && next_valid_q && (disp_line_index == next_line_q);

  // ---------------------------------------------------------------------------
  // Slice 0 from a line start that was not predicted
  // ---------------------------------------------------------------------------
  // A strobe that was not predicted, as in the first lines after a core reset,
  // is decoded one cycle late. Where it starts slice 0's boundary line, the
  // boundary and a window that begins in the same line are still counted from
  // it. A window that begins earlier cannot be placed, so neither is armed
  // and a taken frame is skipped at line 0.
  localparam int unsigned BLIND_DELAY = 1;

  logic               blind_decode_q;
  logic [  SUM_W-1:0] blind_sum_q;
  logic               blind_first;
  logic               blind_window_fits;
  logic [CYCLE_W-1:0] blind_window_offset;
  logic               blind_arm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blind_decode_q <= 1'b0;
      blind_sum_q    <= '0;
    end else begin
      blind_decode_q <= disp_line_start && !line_predicted;
      if (disp_line_start) begin
        blind_sum_q <= SUM_W'(disp_line_index) + SUM_W'(cdc_frame_global.lead_lines);
      end
    end
  end

  assign blind_first = blind_decode_q && (v_total_q != '0) && (blind_sum_q == SUM_W'(v_total_q));
  assign blind_window_offset = cdc_frame_global.lead_cycles - cdc_frame_global.pose_window;
  assign blind_window_fits = (cdc_frame_global.pose_window <= cdc_frame_global.lead_cycles) &&
      (blind_window_offset > CYCLE_W'(BLIND_DELAY));
  assign blind_arm = blind_first && blind_window_fits;

  // ---------------------------------------------------------------------------
  // Boundary and window timers
  // ---------------------------------------------------------------------------
  logic                    boundary_armed_q;
  logic [     CYCLE_W-1:0] boundary_count_q;
  logic [     SLICE_W-1:0] boundary_slice_q;
  logic                    boundary_now;
  logic [     SLICE_W-1:0] boundary_now_slice;
  logic                    window_armed_q;
  logic [     CYCLE_W-1:0] window_count_q;
  logic [     SLICE_W-1:0] window_slice_q;
  logic                    window_open_q;
  logic                    window_first_q;
  logic                    window_placed_q;
  logic [     SLICE_W-1:0] window_placed_slice_q;
  logic [BACK_LINES_W-1:0] window_placed_lines_q;
  logic                    window_kept;
  logic                    window_stale;
  logic                    line_start_q;
  logic [     CYCLE_W-1:0] window_start_offset;
  logic                    window_engaged;
  logic                    window_live;
  logic                    engine_running;
  logic                    frame_armed;
  logic                    window_begins;
  logic [     SLICE_W-1:0] window_begins_slice;
  logic                    strobe_boundary;
  logic                    strobe_window;

  assign strobe_boundary = line_predicted && next_boundary_q;
  assign strobe_window = line_predicted && next_window_due_q && !window_placed_q;

  // A window found due after its own line start has passed, which a change of
  // N_S can cause, opens at once, so that no boundary loses its window.
  assign window_start_offset = next_window_exact_q ? next_window_offset_q : '0;

  // A placed window blocks a second one only for its own boundary. The last
  // step of each decode checks the next line against the slice and distance
  // of that boundary, and where a take has removed or moved it the window is
  // stale. The stale window is dropped with its timer, so the window of the
  // next boundary is placed as usual.
  assign window_kept = next_valid_q && (next_window_slice_q == window_placed_slice_q) &&
      (next_window_distance_q == COORD_W'(window_placed_lines_q));
  assign window_stale = (decode_step_q == DECODE_CHECK) && window_placed_q && !window_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_placed_q <= 1'b0;
    end else if (line_predicted) begin
      window_placed_q <= !next_boundary_q && ((window_placed_q && !window_stale) || strobe_window);
    end else if (blind_arm || window_stale) begin
      window_placed_q <= 1'b0;
    end
  end

  // Lines from the line being decoded to the placed window's boundary line,
  // counted down in the cycle after each strobe to keep the strobe's load low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_start_q <= 1'b0;
    end else begin
      line_start_q <= disp_line_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_placed_slice_q <= '0;
      window_placed_lines_q <= '0;
    end else if (strobe_window) begin
      window_placed_slice_q <= next_window_slice_q;
      window_placed_lines_q <= BACK_LINES_W'(next_window_distance_q);
    end else if (line_start_q && (window_placed_lines_q != '0)) begin
      window_placed_lines_q <= window_placed_lines_q - 1'b1;
    end
  end

  always_comb begin
    boundary_now       = 1'b0;
    boundary_now_slice = boundary_slice_q;
    if (strobe_boundary && (cdc_frame_global.lead_cycles == '0)) begin
      boundary_now       = 1'b1;
      boundary_now_slice = next_boundary_slice_q;
    end else if (boundary_armed_q && (boundary_count_q == '0)) begin
      boundary_now = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_armed_q <= 1'b0;
      boundary_count_q <= '0;
      boundary_slice_q <= '0;
    end else if (strobe_boundary && (cdc_frame_global.lead_cycles != '0)) begin
      boundary_armed_q <= 1'b1;
      boundary_count_q <= cdc_frame_global.lead_cycles - 1'b1;
      boundary_slice_q <= next_boundary_slice_q;
    end else if (blind_arm) begin
      boundary_armed_q <= 1'b1;
      boundary_count_q <= cdc_frame_global.lead_cycles - CYCLE_W'(BLIND_DELAY + 1);
      boundary_slice_q <= '0;
    end else if (boundary_armed_q) begin
      boundary_armed_q <= (boundary_count_q != '0);
      boundary_count_q <= boundary_count_q - 1'b1;
    end
  end

  // Offset 0 puts the first window cycle on the strobe itself
  always_comb begin
    window_begins       = 1'b0;
    window_begins_slice = window_slice_q;
    if (strobe_window && (window_start_offset == '0)) begin
      window_begins       = 1'b1;
      window_begins_slice = next_window_slice_q;
    end else if (window_armed_q && (window_count_q == '0)) begin
      window_begins = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_armed_q <= 1'b0;
      window_count_q <= '0;
      window_slice_q <= '0;
    end else if (strobe_window && (window_start_offset != '0)) begin
      window_armed_q <= 1'b1;
      window_count_q <= window_start_offset - 1'b1;
      window_slice_q <= next_window_slice_q;
    end else if (blind_arm) begin
      window_armed_q <= 1'b1;
      window_count_q <= blind_window_offset - CYCLE_W'(BLIND_DELAY + 1);
      window_slice_q <= '0;
    end else if (window_armed_q) begin
      window_armed_q <= (window_count_q != '0) && !window_stale;
      window_count_q <= window_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q  <= 1'b0;
      window_first_q <= 1'b0;
    end else if (boundary_now) begin
      window_open_q <= 1'b0;
    end else if (window_stale && !boundary_armed_q) begin
      // An armed boundary owns the open window, which is not the stale one
      window_open_q <= 1'b0;
    end else if (window_begins && window_engaged) begin
      window_open_q  <= 1'b1;
      window_first_q <= (window_begins_slice == '0);
    end else if (!window_live) begin
      window_open_q <= 1'b0;
    end
  end

  assign pose_ready = ((window_open_q && window_live) || (window_begins && window_engaged)) &&
      !boundary_now;

  // ---------------------------------------------------------------------------
  // Pending and slice pose
  // ---------------------------------------------------------------------------
  slv_pose_t               pending_pose_q;
  logic                    pending_valid_q;
  slv_pose_t               slice_pose_q;
  logic                    boundary_q;
  logic      [SLICE_W-1:0] boundary_slice_index_q;
  logic                    boundary_engaged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q             <= 1'b0;
      boundary_slice_index_q <= '0;
    end else begin
      boundary_q <= boundary_now;
      if (boundary_now) begin
        boundary_slice_index_q <= boundary_now_slice;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      slice_pose_q    <= IDENTITY_POSE;
    end else if (boundary_q) begin
      pending_valid_q <= 1'b0;
      if (boundary_engaged && pending_valid_q) begin
        slice_pose_q <= pending_pose_q;
      end
    end else if (pose_valid && pose_ready) begin
      pending_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pose_valid && pose_ready) begin
      pending_pose_q <= pose_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine state
  // ---------------------------------------------------------------------------
  // Fate of the frame whose slice 0 boundary has passed, and whether a take is
  // armed for the frame after it. An immediate take leaves the next frame
  // taken until its slice 0 window begins, which arms or declines it.
  typedef enum logic [2:0] {
    FRAME_STOPPED        = 3'd0,
    FRAME_SKIPPED        = 3'd1,
    FRAME_ARMED          = 3'd2,
    FRAME_PRODUCED       = 3'd3,
    FRAME_PRODUCED_ARMED = 3'd4,
    FRAME_TAKEN          = 3'd5,
    FRAME_DECLINED       = 3'd6
  } frame_state_e;

  frame_state_e            frame_state_q;
  frame_state_e            frame_state_next;
  take_state_e             take_state_q;
  logic                    enable_q;
  logic                    take_wanted_q;
  logic                    work_done_q;
  logic                    producing_q;
  logic                    setup_busy_q;
  logic                    take_line_seen_q;
  logic                    first_window_seen_q;
  logic                    parity_q;
  logic         [EYES-1:0] eye_done_q;
  logic                    stopped;
  logic                    frame_taken;
  logic                    frame_declined;
  logic                    first_window_begins;
  logic                    first_window_begun;
  logic                    first_boundary_now;
  logic                    frame_decide;
  logic                    take_point;
  logic                    frame_start;
  logic                    take_discarded;
  logic                    take_cancel;
  logic                    take_ask;
  logic                    boundary_first;
  logic                    boundary_produce;
  logic                    boundary_skip;
  logic                    abandon;

  assign engine_running = (frame_state_q == FRAME_PRODUCED) ||
      (frame_state_q == FRAME_PRODUCED_ARMED);
  assign frame_armed = (frame_state_q == FRAME_ARMED) || (frame_state_q == FRAME_PRODUCED_ARMED);
  assign stopped = (frame_state_q == FRAME_STOPPED);
  assign frame_taken = (frame_state_q == FRAME_TAKEN);
  assign frame_declined = (frame_state_q == FRAME_DECLINED);

  // ENABLE written again after an APB reset is a new request, also after a
  // take that the reset discarded or cancelled
  assign immediate_take = stopped && enable_q && (take_state_q == TAKE_IDLE);
  assign take_point     = disp_line_start && (disp_line_index == line_height_q) &&
      ((frame_state_q == FRAME_PRODUCED) || (frame_state_q == FRAME_SKIPPED));
  assign size_hold_start = take_point && enable_q;
  assign take_done_ok   = (take_state_q == TAKE_REQUEST) && cdc_frame_take_done && cdc_frame_take_valid;
  assign take_discarded = (take_state_q == TAKE_REQUEST) && cdc_frame_take_done && !cdc_frame_take_valid;
  assign frame_start = (take_state_q == TAKE_START) && !setup_busy_q;

  // Slice 0's boundary produces an armed frame and skips a declined one
  assign boundary_first = boundary_q && (boundary_slice_index_q == '0);
  assign boundary_produce = boundary_first && frame_armed;
  assign boundary_skip = boundary_first && frame_declined;

  // The first cycle of slice 0's window decides an immediately taken frame, or
  // the boundary itself where no window begins before it
  assign first_window_begins = window_begins && (window_begins_slice == '0);
  assign first_boundary_now = boundary_now && (boundary_now_slice == '0);
  assign frame_decide = first_window_begins || first_boundary_now;
  assign first_window_begun = first_window_seen_q || frame_decide;

  // Slice 0's window found overdue began before frame control could place it,
  // as after a take that raised POSE_WINDOW or a line start that was not
  // predicted. A taken frame declines that frame as if the take had come after
  // the window began.
  logic line_blind_q;
  logic first_window_late;

  // A line start not predicted since slice 0's last boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_blind_q <= 1'b1;
    end else if (disp_line_start && !line_predicted) begin
      line_blind_q <= 1'b1;
    end else if (first_boundary_now) begin
      line_blind_q <= 1'b0;
    end
  end

  assign first_window_late = strobe_window && !next_window_exact_q && (next_window_slice_q == '0);

  // An immediate take after slice 0's boundary in the blanking finds the frame
  // of that boundary skipped, so it takes again at that frame's take point.
  // After a core reset that boundary can pass unseen, and a taken frame that
  // reaches line 0 with no slice 0 boundary seen or counting is skipped too.
  logic line_blank_q;
  logic first_boundary_passed_q;
  logic first_boundary_unseen;

  assign first_boundary_unseen = line_zero && line_blind_q &&
      !(boundary_armed_q && (boundary_slice_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_blank_q <= 1'b0;
    end else if (disp_line_start) begin
      line_blank_q <= (disp_line_index >= line_height_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_boundary_passed_q <= 1'b0;
    end else if (line_zero) begin
      first_boundary_passed_q <= 1'b0;
    end else if (first_boundary_now && line_blank_q) begin
      first_boundary_passed_q <= 1'b1;
    end
  end

  // The take at once after a core reset counts from the release, but ENABLE
  // reaches enable_q only in the fourth cycle. A line 0 strobe seen before
  // then came after the take, and its frame lost slice 0's boundary in the
  // reset, so the take skips that frame.
  localparam int unsigned RESET_TAKE_CYCLES = 4;

  logic [2:0] reset_cycles_q;
  logic       reset_settling;
  logic       reset_line_zero_q;
  logic       reset_frame_lost;

  assign reset_settling   = (reset_cycles_q != 3'(RESET_TAKE_CYCLES));
  assign reset_frame_lost = reset_settling && (reset_line_zero_q || line_zero);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_cycles_q <= '0;
    end else if (reset_settling) begin
      reset_cycles_q <= reset_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_line_zero_q <= 1'b0;
    end else if (!reset_settling) begin
      reset_line_zero_q <= 1'b0;
    end else if (line_zero) begin
      reset_line_zero_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_window_seen_q <= 1'b0;
    end else if (first_boundary_now) begin
      first_window_seen_q <= 1'b0;
    end else if (first_window_begins) begin
      first_window_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= cdc_frame_enable;
    end
  end

  // A take arms the next frame, and slice 0's boundary produces or skips it.
  // An immediate take that comes after slice 0's window has begun declines that
  // frame. A skipped frame takes again at its own take point.
  always_comb begin
    frame_state_next = frame_state_q;
    unique case (frame_state_q)
      FRAME_STOPPED: begin
        if (immediate_take && (first_boundary_passed_q || reset_frame_lost)) begin
          frame_state_next = FRAME_SKIPPED;
        end else if (immediate_take) begin
          frame_state_next = first_window_begun ? FRAME_DECLINED : FRAME_TAKEN;
        end
      end
      FRAME_TAKEN: begin
        if (take_discarded) begin
          frame_state_next = FRAME_STOPPED;
        end else if (take_cancel) begin
          frame_state_next = FRAME_STOPPED;
        end else if (first_boundary_unseen) begin
          frame_state_next = FRAME_SKIPPED;
        end else if (frame_decide) begin
          frame_state_next = (work_done_q && !first_window_late) ? FRAME_ARMED : FRAME_DECLINED;
        end
      end
      FRAME_DECLINED: begin
        if (boundary_skip) begin
          frame_state_next = FRAME_SKIPPED;
        end else if (take_discarded || take_cancel) begin
          frame_state_next = FRAME_STOPPED;
        end
      end
      FRAME_SKIPPED: begin
        if (take_point) begin
          frame_state_next = enable_q ? FRAME_ARMED : FRAME_STOPPED;
        end else if (boundary_first || take_discarded || take_cancel) begin
          frame_state_next = FRAME_STOPPED;
        end
      end
      FRAME_PRODUCED: begin
        if (take_point && enable_q) begin
          frame_state_next = boundary_first ? FRAME_ARMED : FRAME_PRODUCED_ARMED;
        end else if (boundary_first) begin
          frame_state_next = FRAME_STOPPED;
        end
      end
      FRAME_ARMED, FRAME_PRODUCED_ARMED: begin
        if (boundary_produce) begin
          frame_state_next = FRAME_PRODUCED;
        end else if (take_discarded || take_cancel) begin
          frame_state_next = engine_running ? FRAME_PRODUCED : FRAME_STOPPED;
        end
      end
      default: frame_state_next = FRAME_STOPPED;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FRAME_STOPPED;
    end else begin
      frame_state_q <= frame_state_next;
    end
  end

  // A take that waits for the frame in production is asked for only with
  // ENABLE still high. ENABLE seen low before then cancels it, so an APB reset
  // cannot let it complete later from the reset copy.
  assign take_cancel = take_wanted_q && (take_state_q == TAKE_IDLE) && !enable_q;
  assign take_ask    = take_wanted_q && (take_state_q == TAKE_IDLE) && !producing_q && enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_wanted_q <= 1'b0;
    end else if (immediate_take || (take_point && enable_q)) begin
      take_wanted_q <= 1'b1;
    end else if (take_ask || take_cancel) begin
      take_wanted_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Take
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_state_q <= TAKE_IDLE;
      work_done_q  <= 1'b0;
    end else begin
      unique case (take_state_q)
        // An immediately taken frame is decided from work_done_q, which must
        // not hold the previous take's result in the cycle after the take
        TAKE_IDLE: begin
          if (immediate_take) begin
            work_done_q <= 1'b0;
          end
          if (take_ask) begin
            take_state_q <= TAKE_REQUEST;
            work_done_q  <= 1'b0;
          end
        end
        TAKE_REQUEST: begin
          if (take_done_ok) begin
            take_state_q <= TAKE_START;
          end else if (take_discarded) begin
            take_state_q <= TAKE_IDLE;
          end
        end
        TAKE_START: begin
          if (frame_start) begin
            take_state_q <= TAKE_WORK;
          end
        end
        TAKE_WORK: begin
          if (setup_frame_frame_done) begin
            take_state_q <= TAKE_IDLE;
            work_done_q  <= 1'b1;
          end
        end
        default: take_state_q <= TAKE_IDLE;
      endcase
    end
  end

  // The crossing starts a take on a level in its idle state, so the request
  // drops in the cycle that reports the take done.
  assign frame_cdc_take_req = (take_state_q == TAKE_REQUEST) && !cdc_frame_take_done;

  // The hold is set only at a take point and cleared by an immediate take, so
  // it alone tells a take point's copy from an immediate one
  assign take_apply_later = take_done_ok && size_hold_q && !line_zero;
  assign take_apply_now = take_done_ok && !take_apply_later;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_eye_frame_start   <= 1'b0;
      frame_grid_frame_start  <= 1'b0;
      frame_setup_frame_start <= 1'b0;
      frame_event_frame       <= 1'b0;
      parity_q                <= 1'b0;
    end else begin
      frame_eye_frame_start   <= frame_start;
      frame_grid_frame_start  <= frame_start;
      frame_setup_frame_start <= frame_start;
      frame_event_frame       <= frame_start;
      if (frame_start) begin
        parity_q <= !parity_q;
      end
    end
  end

  assign frame_eye_frame_parity = parity_q;

  // ---------------------------------------------------------------------------
  // Production of the previous frame
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      producing_q <= 1'b0;
      eye_done_q  <= '0;
    end else if (frame_start) begin
      producing_q <= !(frame_declined || (frame_state_q == FRAME_SKIPPED));
      eye_done_q  <= '0;
    end else if (boundary_skip || (frame_taken && first_boundary_unseen)) begin
      producing_q <= 1'b0;
    end else begin
      eye_done_q <= eye_done_q | eye_frame_frame_done;
      if (&(eye_done_q | eye_frame_frame_done)) begin
        producing_q <= 1'b0;
      end
    end
  end

  // Abandon at the line start after the take point if the frame is unfinished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_line_seen_q <= 1'b0;
    end else if (frame_start) begin
      take_line_seen_q <= 1'b0;
    end else if (disp_line_start) begin
      take_line_seen_q <= engine_running && (disp_line_index == line_height_q);
    end
  end

  assign abandon = disp_line_start && take_line_seen_q && producing_q && !frame_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_eye_abandon <= 1'b0;
    end else begin
      frame_eye_abandon <= abandon;
    end
  end

  assign frame_eye_running = engine_running;
  assign frame_cdc_running = engine_running;

  // ---------------------------------------------------------------------------
  // Slice dispatch
  // ---------------------------------------------------------------------------
  logic                        dispatch_open_q;
  logic [SLICE_W:0]            slices_due_q;
  logic [SLICE_W:0]            next_setup_q;
  logic [SLICE_W:0]            frame_slices_q;
  logic [ EYES-1:0][SLICE_W:0] slices_done_q;
  logic                        bank_free;
  logic                        setup_ready;
  logic                        dispatch;
  logic                        boundary_in_frame;
  logic                        late_frame_start;

  // Bank k mod 2 is free once both eyes have finished slice k - 2
  always_comb begin
    bank_free = 1'b1;
    for (int eye = 0; eye < EYES; eye++) begin
      if ((next_setup_q >= (SLICE_W + 1)'(2)) && (slices_done_q[eye] + 1'b1 < next_setup_q)) begin
        bank_free = 1'b0;
      end
    end
  end

  assign setup_ready = !setup_busy_q && (take_state_q == TAKE_IDLE) && bank_free &&
      ((next_setup_q != '0) || work_done_q);
  assign dispatch = dispatch_open_q && (next_setup_q < slices_due_q) && setup_ready &&
      !frame_setup_slice_start;

  // A take whose copy completes after slice 0's boundary starts a frame that
  // is already produced. Its slice count then comes from the new copy.
  assign late_frame_start = frame_start && (frame_state_q == FRAME_PRODUCED);

  // Later boundaries of a produced frame, slice 0 counted by boundary_produce
  assign boundary_in_frame = boundary_q && engine_running && dispatch_open_q &&
      (boundary_slice_index_q != '0) && ((SLICE_W + 1)'(boundary_slice_index_q) < frame_slices_q);
  assign boundary_engaged = boundary_produce || boundary_in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_open_q <= 1'b0;
      slices_due_q    <= '0;
      next_setup_q    <= '0;
      frame_slices_q  <= '0;
    end else begin
      if (boundary_produce) begin
        dispatch_open_q <= 1'b1;
        slices_due_q    <= (SLICE_W + 1)'(1);
        next_setup_q    <= '0;
        frame_slices_q  <= (SLICE_W + 1)'(frame_slices);
      end else begin
        if (boundary_in_frame && ((SLICE_W + 1)'(boundary_slice_index_q) >= slices_due_q)) begin
          slices_due_q <= (SLICE_W + 1)'(boundary_slice_index_q) + 1'b1;
        end
        if (dispatch) begin
          next_setup_q <= next_setup_q + 1'b1;
        end
        if (late_frame_start) begin
          frame_slices_q <= (SLICE_W + 1)'(frame_slices);
        end
        if (abandon || (boundary_first && !boundary_produce)) begin
          dispatch_open_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slices_done_q <= '0;
    end else if (frame_start) begin
      slices_done_q <= '0;
    end else begin
      for (int eye = 0; eye < EYES; eye++) begin
        if (eye_frame_slice_done[eye]) begin
          slices_done_q[eye] <= slices_done_q[eye] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_busy_q <= 1'b0;
    end else if (frame_setup_frame_start || frame_setup_slice_start) begin
      setup_busy_q <= 1'b1;
    end else if (setup_frame_frame_done || setup_frame_slice_done) begin
      setup_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_setup_slice_start <= 1'b0;
      frame_setup_slice_index <= '0;
      frame_setup_slice_bank  <= 1'b0;
      frame_setup_slice_pose  <= IDENTITY_POSE;
    end else begin
      frame_setup_slice_start <= dispatch;
      if (dispatch) begin
        frame_setup_slice_index <= SLICE_W'(next_setup_q);
        frame_setup_slice_bank  <= next_setup_q[0];
        frame_setup_slice_pose  <= slice_pose_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window engagement and events
  // ---------------------------------------------------------------------------
  // A window belongs to the frame of its boundary. Slice 0's window is that of
  // the armed frame and later windows are those of the produced frame, so a
  // stopped or skipped frame opens none. A taken frame is armed in the window's
  // first cycle if its work is done. A window whose take is discarded closes at
  // once, because its frame will not be produced.
  assign window_engaged = (window_begins_slice == '0) ?
      (frame_armed || (frame_taken && work_done_q && !first_window_late)) :
      engine_running;
  assign window_live = window_first_q ? frame_armed : engine_running;

  logic late_slice;

  // A setup that cannot start in the cycle after its boundary is late
  assign late_slice = boundary_in_frame &&
      !((next_setup_q == (SLICE_W + 1)'(boundary_slice_index_q)) && setup_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_event_late_pose    <= 1'b0;
      frame_event_late_slice   <= 1'b0;
      frame_event_timing_error <= 1'b0;
    end else begin
      frame_event_late_pose    <= boundary_q && boundary_engaged && !pending_valid_q;
      frame_event_late_slice   <= late_slice;
      frame_event_timing_error <= boundary_produce && !work_done_q;
    end
  end

endmodule
