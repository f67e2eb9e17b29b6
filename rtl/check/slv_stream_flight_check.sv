// =============================================================================
// slv_stream_flight_check.sv : row pair flight and skip slot assertions
// =============================================================================

module slv_stream_flight_check
  import slv_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sample_valid_q,
    input logic                      sample_start,
    input logic                      sample_behind_q,
    input logic                      behind_q,
    input logic signed [COORD_W+1:0] flight_rows_q,
    input logic signed [COORD_W+1:0] flight_cols_q,
    input slv_slot_t                 slot_q,
    input slv_slot_t                 skip_slot_q
);

  // ---------------------------------------------------------------------------
  // Sample and flight
  // ---------------------------------------------------------------------------
  a_one_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sample_start |-> !sample_valid_q)
  else $error("%m: second row pair sampled while one is in flight");

  // Within a frame the stream only moves forward
  a_flight_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flight_rows_q >= 0) && ((flight_rows_q != 0) || (flight_cols_q >= 0)))
  else $error("%m: negative flight %0d rows %0d columns", flight_rows_q, flight_cols_q);

  // A flight from a row pair issued in time never replaces the one in use
  // while the eye is behind
  a_flight_kept_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {flight_rows_q, flight_cols_q}
  ) |-> $past(
      sample_behind_q || !behind_q
  ))
  else $error("%m: flight of a row pair issued in time taken while behind");

  // ---------------------------------------------------------------------------
  // Skip slot
  // ---------------------------------------------------------------------------
  a_skip_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) (skip_slot_q.frame == $past(
      slot_q.frame
  )) |-> (skip_slot_q.row > $past(
      slot_q.row
  )) || ((skip_slot_q.row == $past(
      slot_q.row
  )) && (skip_slot_q.col >= $past(
      slot_q.col
  ))))
  else $error("%m: skip slot before the next slot");

  a_skip_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(skip_slot_q))
  else $error("%m: skip slot unknown");

endmodule

bind slv_stream_flight slv_stream_flight_check u_stream_flight_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .sample_valid_q (sample_valid_q),
    .sample_start   (sample_start),
    .sample_behind_q(sample_behind_q),
    .behind_q       (behind_q),
    .flight_rows_q  (flight_rows_q),
    .flight_cols_q  (flight_cols_q),
    .slot_q         (slot_q),
    .skip_slot_q    (skip_slot_q)
);
