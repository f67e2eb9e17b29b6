// =============================================================================
// slv_setup_check.sv : sequencing assertions of the slice setup
// =============================================================================

module slv_setup_check
  import slv_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] state_q,
    input logic               program_slice_q,
    input logic               frame_setup_frame_start,
    input logic               frame_setup_slice_start,
    input logic               setup_frame_frame_done,
    input logic               setup_frame_slice_done,
    input logic               setup_table_write,
    input logic               setup_table_eye,
    input logic               setup_table_both,
    input logic [LAYER_W-1:0] setup_table_layer,
    input logic [   EYES-1:0] setup_eye_ready,
    input logic               route_valid_wb
);

  localparam logic [1:0] IDLE = 2'd0;

  // Left eye's ready seen since the slice started
  logic left_ready_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_ready_seen <= 1'b0;
    end else if (frame_setup_slice_start && (state_q == IDLE)) begin
      left_ready_seen <= 1'b0;
    end else if (setup_eye_ready[0]) begin
      left_ready_seen <= 1'b1;
    end
  end

  // Words written of the entry in progress, per eye
  logic [EYES-1:0][TABLE_WORD_W-1:0] entry_count_q;
  logic [EYES-1:0][     LAYER_W-1:0] entry_layer_q;
  logic [EYES-1:0]                   eye_write;

  for (genvar eye = 0; eye < EYES; eye++) begin : g_eye
    assign eye_write[eye] = setup_table_write && (setup_table_both || (setup_table_eye == 1'(eye)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_count_q[eye] <= '0;
        entry_layer_q[eye] <= '0;
      end else if (eye_write[eye]) begin
        entry_layer_q[eye] <= setup_table_layer;
        entry_count_q[eye] <= (32'(entry_count_q[eye]) == TABLE_WORDS - 1) ? '0 :
            entry_count_q[eye] + 1'b1;
      end
    end

    a_entry_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        (eye_write[eye] && (entry_count_q[eye] != '0)) |->
        (setup_table_layer == entry_layer_q[eye]))
    else $error("%m: table entry interleaved with another of the same eye");
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_setup_frame_start || frame_setup_slice_start) |-> (state_q == IDLE))
  else $error("%m: setup started while a program runs");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(frame_setup_frame_start && frame_setup_slice_start))
  else $error("%m: frame and slice setup started together");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (setup_frame_frame_done || setup_frame_slice_done) |=>
      !(setup_frame_frame_done || setup_frame_slice_done))
  else $error("%m: done held for more than a cycle");

  a_table_write_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n) setup_table_write |-> program_slice_q)
  else $error("%m: table written by the per-frame program");

  a_left_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_eye_ready[1] |-> (left_ready_seen || setup_eye_ready[0]))
  else $error("%m: right eye ready before the left");

  a_slice_done_after_eyes :
  assert property (@(posedge clk) disable iff (!rst_n) setup_frame_slice_done |-> left_ready_seen)
  else $error("%m: slice done before the left eye was ready");

  a_no_result_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == IDLE) |-> !route_valid_wb)
  else $error("%m: result retired while the setup is idle");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {setup_frame_frame_done, setup_frame_slice_done, setup_table_write, setup_eye_ready}
  ))
  else $error("%m: control output unknown");

endmodule

bind slv_setup slv_setup_check u_setup_check (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .state_q                (state_q),
    .program_slice_q        (program_slice_q),
    .frame_setup_frame_start(frame_setup_frame_start),
    .frame_setup_slice_start(frame_setup_slice_start),
    .setup_frame_frame_done (setup_frame_frame_done),
    .setup_frame_slice_done (setup_frame_slice_done),
    .setup_table_write      (setup_table_write),
    .setup_table_eye        (setup_table_eye),
    .setup_table_both       (setup_table_both),
    .setup_table_layer      (setup_table_layer),
    .setup_eye_ready        (setup_eye_ready),
    .route_valid_wb         (route_valid_wb)
);
