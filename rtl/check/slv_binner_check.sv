// =============================================================================
// slv_binner_check.sv : cell binner assertions
// =============================================================================

module slv_binner_check
  import slv_pkg::*;
  import slv_binner_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            frame_eye_frame_start,
    input logic                            setup_binner_ready,
    input logic                            slice_start,
    input logic                            job_waiting,
    input logic                            job_bank,
    input logic [        1:0]              binner_raygen_bank_valid,
    input logic [        1:0][SLICE_W-1:0] binner_raygen_bank_slice,
    input logic [        1:0][   CELL_W:0] binner_raygen_bank_listed,
    input logic                            raygen_binner_release,
    input logic                            raygen_binner_release_bank,
    input logic                            raygen_binner_read,
    input logic                            raygen_binner_bank,
    input logic [ CELL_W-1:0]              raygen_binner_cell,
    input logic                            listing,
    input logic                            list_write,
    input logic                            bank_q,
    input logic [SLICE_W-1:0]              slice_q,
    input logic                            record_valid,
    input logic                            testing,
    input logic                            step_issue,
    input logic                            prep_window,
    input logic                            phase_active,
    input logic [PHASE_W-1:0]              phase
);

  // ---------------------------------------------------------------------------
  // Slice requests
  // ---------------------------------------------------------------------------
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n || frame_eye_frame_start)
    setup_binner_ready && !slice_start |-> !job_waiting)
  else $error("%m: a third slice was handed over while two wait");

  a_record_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> prep_window)
  else $error("%m: layer record written outside its slice");

  // Layer tests of a cell follow each other with no gap
  a_test_steps_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) testing |-> step_issue)
  else $error("%m: idle cycle inside a cell's layer tests");

  // ---------------------------------------------------------------------------
  // Layer preparation
  // ---------------------------------------------------------------------------
  // The box edges between phases need a layer's phases in consecutive cycles
  a_phases_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || frame_eye_frame_start)
    phase_active && (phase != PHASE_W'(PHASES - 1)) |=>
      phase_active && (phase == $past(
      phase
  ) + PHASE_W'(1)))
  else $error("%m: gap inside a layer's corner phases");

  // ---------------------------------------------------------------------------
  // Cell list banks
  // ---------------------------------------------------------------------------
  // The ray generator releases a slice whose remaining row pairs have passed
  // without reading the rest of its lists, so the binner can still be listing
  // that slice. Its last lists then go to the released bank, which is legal
  // because nothing reads the bank before the next slice start on it.
  logic released_listing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_listing_q <= 1'b0;
    end else if (frame_eye_frame_start || slice_start) begin
      released_listing_q <= 1'b0;
    end else if (raygen_binner_release && listing && (raygen_binner_release_bank == bank_q)) begin
      released_listing_q <= 1'b1;
    end
  end

  // Writes
  a_write_own_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_write |-> listing && (binner_raygen_bank_slice[bank_q] == slice_q))
  else $error("%m: cell list written to a bank that holds another slice");

  a_write_valid_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_write |-> binner_raygen_bank_valid[bank_q] || released_listing_q)
  else $error("%m: cell list written to a bank released before its slice was listed");

  // Slice starts
  a_start_after_listing :
  assert property (@(posedge clk) disable iff (!rst_n) slice_start |-> !listing)
  else $error("%m: slice started while bank %0d is still being listed", bank_q);

  a_start_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_start |-> !binner_raygen_bank_valid[job_bank])
  else $error("%m: slice started on a bank the ray generator still holds");

  // Releases and reads
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    raygen_binner_release |-> binner_raygen_bank_valid[raygen_binner_release_bank])
  else $error("%m: release of a bank that holds no slice");

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    raygen_binner_read |-> binner_raygen_bank_valid[raygen_binner_bank])
  else $error("%m: cell list read from a released bank");

  a_read_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    raygen_binner_read |->
      (binner_raygen_bank_listed[raygen_binner_bank] > {1'b0, raygen_binner_cell}))
  else $error("%m: cell list read before the cell was listed");

endmodule

bind slv_binner slv_binner_check u_binner_check (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .frame_eye_frame_start     (frame_eye_frame_start),
    .setup_binner_ready        (setup_binner_ready),
    .slice_start               (slice_start),
    .job_waiting               (job_valid_q[1]),
    .job_bank                  (job_head.bank),
    .binner_raygen_bank_valid  (binner_raygen_bank_valid),
    .binner_raygen_bank_slice  (binner_raygen_bank_slice),
    .binner_raygen_bank_listed (binner_raygen_bank_listed),
    .raygen_binner_release     (raygen_binner_release),
    .raygen_binner_release_bank(raygen_binner_release_bank),
    .raygen_binner_read        (raygen_binner_read),
    .raygen_binner_bank        (raygen_binner_bank),
    .raygen_binner_cell        (raygen_binner_cell),
    .listing                   (state_q != CELL_IDLE),
    .list_write                (list_write),
    .bank_q                    (bank_q),
    .slice_q                   (slice_q),
    .record_valid              (record_keep),
    .prep_window               (state_q == CELL_PREP),
    .testing                   ((state_q == CELL_TEST) && (layer_count_q != '0)),
    .step_issue                (step_issue),
    .phase_active              (phase_active_q),
    .phase                     (phase_q)
);
