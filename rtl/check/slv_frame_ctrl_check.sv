// =============================================================================
// slv_frame_ctrl_check.sv : take, window and dispatch assertions
// =============================================================================

module slv_frame_ctrl_check
  import slv_pkg::*;
#(
    parameter int unsigned BACK_LINES_W = 5
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    disp_line_start,
    input logic                    line_predicted,
    input logic                    strobe_boundary,
    input logic [BACK_LINES_W-1:0] next_window_lines_q,
    input logic [            15:0] pose_window,
    input logic                    take_done_ok,
    input logic                    window_stale,
    input logic                    boundary_engaged,
    input logic                    frame_cdc_take_req,
    input logic                    cdc_frame_take_done,
    input logic                    cdc_frame_take_valid,
    input logic                    pose_ready,
    input logic                    boundary_now,
    input logic                    boundary_q,
    input logic [     SLICE_W-1:0] boundary_slice_index_q,
    input logic                    setup_busy_q,
    input logic                    frame_setup_frame_start,
    input logic                    frame_setup_slice_start,
    input logic [     SLICE_W-1:0] frame_setup_slice_index,
    input logic                    frame_setup_slice_bank,
    input logic [       SLICE_W:0] next_setup_q,
    input logic [       SLICE_W:0] slices_due_q,
    input logic [       SLICE_W:0] frame_slices_q,
    input logic                    dispatch_open_q,
    input logic                    frame_eye_frame_start,
    input logic                    frame_eye_abandon,
    input logic                    frame_eye_running,
    input logic                    boundary_first,
    input logic                    frame_taken,
    input logic                    enable_q,
    input logic                    frame_event_late_slice,
    input logic                    frame_event_timing_error
);

  // Slice index of the previous setup
  logic [SLICE_W-1:0] last_slice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_slice_q <= '0;
    end else if (frame_setup_slice_start) begin
      last_slice_q <= frame_setup_slice_index;
    end
  end

  // Windows that ran to their boundary
  logic ready_q;
  logic window_ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      window_ended_q <= 1'b0;
    end else begin
      ready_q        <= pose_ready;
      window_ended_q <= boundary_now && ready_q;
    end
  end

  // Line starts in a row that were predicted, and line starts since the last
  // copy, both saturating
  localparam int unsigned RUN_W = BACK_LINES_W + 1;

  logic [RUN_W-1:0] predicted_run_q;
  logic [RUN_W-1:0] copy_run_q;
  logic             window_fits_q;
  logic             window_rose_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predicted_run_q <= '0;
    end else if (disp_line_start) begin
      predicted_run_q <= !line_predicted ? '0 : predicted_run_q + RUN_W'(predicted_run_q != '1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_run_q <= '0;
    end else if (take_done_ok) begin
      copy_run_q <= '0;
    end else if (disp_line_start) begin
      copy_run_q <= copy_run_q + RUN_W'(copy_run_q != '1);
    end
  end

  // A boundary's window fits where the lines from the one it begins in were
  // all predicted and the copy was already active in the line before it.
  // Section 8.3 then places it, so it is open in the cycle before the boundary.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_fits_q <= 1'b0;
    end else if (strobe_boundary) begin
      window_fits_q <= (pose_window != '0) &&
          (predicted_run_q >= RUN_W'(next_window_lines_q)) &&
          (copy_run_q > RUN_W'(next_window_lines_q));
    end else if (disp_line_start && !line_predicted) begin
      window_fits_q <= 1'b0;
    end
  end

  // A window rose since the last boundary. A window dropped because its
  // boundary moved away is not counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_rose_q <= 1'b0;
    end else if (boundary_now || window_stale) begin
      window_rose_q <= 1'b0;
    end else if (pose_ready && !ready_q) begin
      window_rose_q <= 1'b1;
    end
  end

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_cdc_take_req |=> frame_cdc_take_req || cdc_frame_take_done)
  else $error("%m: take request dropped before done");

  a_take_drop_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_frame_take_done |-> !frame_cdc_take_req)
  else $error("%m: take request high in the done cycle");

  a_ready_closed_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_now |-> !pose_ready)
  else $error("%m: pose port ready in a boundary cycle");

  // A discarded take closes the window of the frame it armed, and a take
  // that moved the window's boundary away closes it as stale
  a_ready_held_to_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      pose_ready |=> pose_ready || boundary_now || $past(
      (cdc_frame_take_done && !cdc_frame_take_valid) || window_stale
  ))
  else $error("%m: pose window closed before its boundary");

  // A window that ends at a later slice's boundary belongs to a frame the
  // engine produces, and running only changes at slice 0's boundary
  a_ready_in_produced_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (boundary_q && window_ended_q && (boundary_slice_index_q != '0)) |-> frame_eye_running)
  else $error("%m: pose window of slice %0d open in a frame not produced", boundary_slice_index_q);

  // Slice 0's window opens only for a frame decided as produced, so its
  // boundary always starts production
  a_ready_for_taken_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      boundary_q && window_ended_q && (boundary_slice_index_q == '0)
  ) |-> frame_eye_running)
  else $error("%m: pose window of slice 0 open for a frame not produced");

  a_window_before_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      (boundary_q && boundary_engaged && window_fits_q) |-> window_ended_q)
  else $error("%m: no pose window before the boundary of slice %0d", boundary_slice_index_q);

  a_one_window_per_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pose_ready && !ready_q && !boundary_now) |-> !window_rose_q)
  else $error("%m: second pose window before one boundary");

  a_frame_decided :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_first |-> !frame_taken)
  else $error("%m: immediately taken frame undecided at slice 0's boundary");

  // A take is asked for only with ENABLE seen high
  a_take_asked_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      frame_cdc_take_req
  ) |-> $past(
      enable_q
  ))
  else $error("%m: take asked for with ENABLE low");

  a_setup_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_setup_frame_start || frame_setup_slice_start) |-> !setup_busy_q)
  else $error("%m: setup started while busy");

  a_one_setup_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(frame_setup_frame_start && frame_setup_slice_start))
  else $error("%m: frame and slice setup started together");

  a_slice_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_setup_slice_start |-> (frame_setup_slice_bank == frame_setup_slice_index[0]))
  else $error("%m: slice set up in the wrong bank");

  a_slice_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_setup_slice_start |->
      (frame_setup_slice_index == '0) || (frame_setup_slice_index == last_slice_q + 1'b1))
  else $error("%m: slice %0d set up out of order", frame_setup_slice_index);

  a_dispatch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_open_q |-> (next_setup_q <= slices_due_q) && (slices_due_q <= frame_slices_q))
  else $error("%m: slice counters out of range");

  a_running_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) (frame_eye_running != $past(
      frame_eye_running
  )) |-> $past(
      boundary_first
  ))
  else $error("%m: running changed away from slice 0's boundary");

  // Each pulse is checked alone, because pulses of different kinds may come in
  // consecutive cycles, as a frame start followed by TIMING_ERROR
  a_frame_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_eye_frame_start |=> !frame_eye_frame_start)
  else $error("%m: frame start held for more than a cycle");

  a_abandon_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) frame_eye_abandon |=> !frame_eye_abandon)
  else $error("%m: abandon held for more than a cycle");

  a_late_slice_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_event_late_slice |=> !frame_event_late_slice)
  else $error("%m: late slice event held for more than a cycle");

  a_timing_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_event_timing_error |=> !frame_event_timing_error)
  else $error("%m: timing error event held for more than a cycle");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        frame_cdc_take_req,
        pose_ready,
        frame_setup_frame_start,
        frame_setup_slice_start,
        frame_eye_frame_start,
        frame_eye_abandon,
        frame_eye_running
      }
  ))
  else $error("%m: control output unknown");

endmodule

bind slv_frame_ctrl slv_frame_ctrl_check #(
    .BACK_LINES_W(BACK_LINES_W)
) u_frame_ctrl_check (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .disp_line_start         (disp_line_start),
    .line_predicted          (line_predicted),
    .strobe_boundary         (strobe_boundary),
    .next_window_lines_q     (next_window_lines_q),
    .pose_window             (cdc_frame_global.pose_window),
    .take_done_ok            (take_done_ok),
    .window_stale            (window_stale),
    .boundary_engaged        (boundary_engaged),
    .frame_cdc_take_req      (frame_cdc_take_req),
    .cdc_frame_take_done     (cdc_frame_take_done),
    .cdc_frame_take_valid    (cdc_frame_take_valid),
    .pose_ready              (pose_ready),
    .boundary_now            (boundary_now),
    .boundary_q              (boundary_q),
    .boundary_slice_index_q  (boundary_slice_index_q),
    .setup_busy_q            (setup_busy_q),
    .frame_setup_frame_start (frame_setup_frame_start),
    .frame_setup_slice_start (frame_setup_slice_start),
    .frame_setup_slice_index (frame_setup_slice_index),
    .frame_setup_slice_bank  (frame_setup_slice_bank),
    .next_setup_q            (next_setup_q),
    .slices_due_q            (slices_due_q),
    .frame_slices_q          (frame_slices_q),
    .dispatch_open_q         (dispatch_open_q),
    .frame_eye_frame_start   (frame_eye_frame_start),
    .frame_eye_abandon       (frame_eye_abandon),
    .frame_eye_running       (frame_eye_running),
    .boundary_first          (boundary_first),
    .frame_taken             (frame_taken),
    .enable_q                (enable_q),
    .frame_event_late_slice  (frame_event_late_slice),
    .frame_event_timing_error(frame_event_timing_error)
);
