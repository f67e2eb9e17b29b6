// =============================================================================
// slv_stream_out_check.sv : slot order and stream protocol assertions
// =============================================================================

module slv_stream_out_check
  import slv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1920
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic      [           1:0] state,
    input logic                       issue_live,
    input logic                       issue_active,
    input logic                       flush,
    input logic                       line_zero,
    input logic                       disp_line_start,
    input logic                       restart,
    input logic                       restart_held,
    input logic                       frame_eye_running,
    input logic                       line_event,
    input logic                       frame_done,
    input logic                       issue_slot,
    input logic                       issue_filler,
    input logic                       issue_background,
    input logic      [   COORD_W-1:0] issue_row,
    input logic      [   COORD_W-1:0] issue_col,
    input logic      [   COORD_W-1:0] issue_row_ahead,
    input logic      [   COORD_W-1:0] last_col,
    input logic                       write_accept,
    input logic                       write_frame,
    input logic      [   COORD_W-1:0] write_row,
    input logic      [   COORD_W-1:0] write_col,
    input logic                       buffer_clear,
    input logic                       restart_frame,
    input logic                       issue_pixel,
    input slv_slot_t                  issue_slot_position,
    input logic      [ROW_SLOT_W-1:0] read_row_slot,
    input logic      [   COORD_W-1:0] read_col,
    input logic      [           1:0] queue_count,
    input logic      [           2:0] stale_count,
    input logic                       fetch_valid,
    input logic      [   TDATA_W-1:0] axis_tdata,
    input logic                       axis_tvalid,
    input logic                       axis_tready,
    input logic                       axis_tuser,
    input logic                       axis_tlast,
    input logic                       out_event_underflow
);

  localparam logic [1:0] WAIT = 2'd0;
  localparam logic [1:0] ARMED = 2'd2;
  localparam int unsigned BEATS = 4;
  localparam int unsigned BEAT_COUNT_W = 3;
  localparam int unsigned HOLD_LIMIT = 3;

  logic beat_taken;
  assign beat_taken = axis_tvalid && axis_tready;

  // ---------------------------------------------------------------------------
  // Shadow of the decided slots, oldest first
  // ---------------------------------------------------------------------------
  logic [       BEATS-1:0] shadow_user;
  logic [       BEATS-1:0] shadow_last;
  logic [       BEATS-1:0] shadow_ahead;
  logic [       BEATS-1:0] shadow_prepared;
  logic [BEAT_COUNT_W-1:0] shadow_count;
  logic [BEAT_COUNT_W-1:0] shadow_fill;

  // A flush keeps only the beat on the port
  assign shadow_fill = flush ? BEAT_COUNT_W'(axis_tvalid && !axis_tready)
                             : shadow_count - BEAT_COUNT_W'(beat_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= '0;
    end else begin
      shadow_count <= shadow_fill + BEAT_COUNT_W'(issue_slot || issue_filler);
    end
  end

  // Beats offered ahead of TREADY with no frame in production, and fillers
  // offered ahead in lines the stream does not place, are marked until the
  // end of the line they were offered in
  logic idle_ahead;
  assign idle_ahead = ((issue_active && !issue_live) || issue_filler)
      && !(axis_tready && !axis_tvalid);

  // Pixels that an armed stream prepares for its line 0
  logic armed_prepare;
  assign armed_prepare = (state == ARMED) && issue_pixel && !issue_active && !restart;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < BEATS; entry++) begin
      if ((issue_slot || issue_filler) && (shadow_fill == BEAT_COUNT_W'(entry))) begin
        shadow_user[entry]  <= restart ? !restart_held
            : (!flush && issue_slot && (issue_row == '0) && (issue_col == '0));
        shadow_last[entry] <= !flush && issue_slot && (issue_col == last_col);
        shadow_ahead[entry] <= idle_ahead;
        shadow_prepared[entry] <= armed_prepare;
      end else if (beat_taken && (entry < BEATS - 1)) begin
        shadow_user[entry] <= shadow_user[entry+1];
        shadow_last[entry] <= shadow_last[entry+1];
        shadow_ahead[entry] <= shadow_ahead[entry+1] && !disp_line_start;
        shadow_prepared[entry] <= shadow_prepared[entry+1];
      end else if (disp_line_start) begin
        shadow_ahead[entry] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One beat per decided slot, in raster order
  // ---------------------------------------------------------------------------
  a_beats_match_decisions :
  assert property (@(posedge clk) disable iff (!rst_n)
      BEAT_COUNT_W'(queue_count) + BEAT_COUNT_W'(fetch_valid) == shadow_count)
  else $error("%m: %0d beats held for %0d decided slots", queue_count + fetch_valid, shadow_count);

  a_beat_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_taken |-> (axis_tuser == shadow_user[0]) && (axis_tlast == shadow_last[0]))
  else
    $error(
        "%m: TUSER %b TLAST %b, slot wants %b %b",
        axis_tuser,
        axis_tlast,
        shadow_user[0],
        shadow_last[0]
    );

  a_issue_in_raster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_slot && !frame_done && !line_event)
      |=> ((issue_row == $past(
      issue_row
  )) && (issue_col == $past(
      issue_col
  ) + COORD_W'(1))) || ((issue_row == $past(
      issue_row
  ) + COORD_W'(1)) && (issue_col == '0) && ($past(
      issue_col
  ) == $past(
      last_col
  ))))
  else $error("%m: slot decided out of raster order");

  a_position_held :
  assert property (@(posedge clk) disable iff (!rst_n) (!issue_slot && !line_event) |=> $stable(
      issue_row
  ) && $stable(
      issue_col
  ))
  else $error("%m: slot position moved without a decision");

  // ---------------------------------------------------------------------------
  // Buffer writes stay behind the reads of row r - 3
  // ---------------------------------------------------------------------------
  a_write_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_accept && (state != WAIT))
      |-> (write_row < issue_row_ahead)
          || ((write_row == issue_row_ahead) && (write_col < issue_col)))
  else
    $error(
        "%m: pixel (%0d, %0d) written before slot (%0d, %0d) was read",
        write_col,
        write_row,
        write_col,
        write_row - COORD_W'(3)
    );

  a_early_rows_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_accept && (state == WAIT)) |-> (write_row < COORD_W'(3)))
  else $error("%m: row %0d written before the stream has a position", write_row);

  // ---------------------------------------------------------------------------
  // Pixels read from the buffer belong to their slot
  // ---------------------------------------------------------------------------
  // Every buffer location records the row and frame of its last write since
  // the row entered the buffer. The invalidation mirrors the row trackers: a
  // clear drops every row, and a restart keeps only the early rows of the new
  // frame, unless the same cycle writes the location.
  typedef struct packed {
    logic               valid;
    logic               frame;
    logic [COORD_W-1:0] row;
  } written_t;

  localparam int unsigned COL_INDEX_W = $clog2(MAX_WIDTH);

  written_t written[PIXEL_BUFFER_ROWS][MAX_WIDTH];
  slv_slot_t read_slot;
  written_t read_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < PIXEL_BUFFER_ROWS; slot++) begin
        for (int col = 0; col < MAX_WIDTH; col++) begin
          written[slot][col].valid <= 1'b0;
        end
      end
    end else if (buffer_clear) begin
      for (int slot = 0; slot < PIXEL_BUFFER_ROWS; slot++) begin
        for (int col = 0; col < MAX_WIDTH; col++) begin
          written[slot][col].valid <= 1'b0;
        end
      end
    end else begin
      if (restart) begin
        for (int slot = 0; slot < PIXEL_BUFFER_ROWS; slot++) begin
          for (int col = 0; col < MAX_WIDTH; col++) begin
            if ((written[slot][col].frame != restart_frame)
                || (written[slot][col].row >= COORD_W'(PIXEL_BUFFER_ROWS))) begin
              written[slot][col].valid <= 1'b0;
            end
          end
        end
      end
      if (write_accept && (write_col < COORD_W'(MAX_WIDTH))) begin
        written[ROW_SLOT_W'(write_row%COORD_W'(PIXEL_BUFFER_ROWS))][COL_INDEX_W'(write_col)] <= '{
            valid: 1'b1,
            frame: write_frame,
            row: write_row
        };
      end
    end
  end

  // A restart that keeps a beat reads pixel (1, 0) of the new frame
  assign read_slot = restart_held ?
      '{frame: restart_frame, row: '0, col: COORD_W'(1)}
      : issue_slot_position;
  assign read_entry = (read_row_slot < ROW_SLOT_W'(PIXEL_BUFFER_ROWS)) && (read_col < COORD_W'(MAX_WIDTH))
      ? written[read_row_slot][COL_INDEX_W'(read_col)] : '0;

  a_read_own_pixel :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_pixel |-> read_entry.valid && (read_entry.frame == read_slot.frame)
                      && (read_entry.row == read_slot.row) && (read_col == read_slot.col)
                      && (read_row_slot == ROW_SLOT_W'(read_slot.row % PIXEL_BUFFER_ROWS)))
  else
    $error(
        "%m: slot (%0d, %0d) of frame %0d sent from the buffer, location holds row %0d frame %0d valid %b",
        $sampled(
            read_slot.col
        ),
        $sampled(
            read_slot.row
        ),
        $sampled(
            read_slot.frame
        ),
        $sampled(
            read_entry.row
        ),
        $sampled(
            read_entry.frame
        ),
        $sampled(
            read_entry.valid
        )
    );

  // ---------------------------------------------------------------------------
  // AXI4-Stream
  // ---------------------------------------------------------------------------
  logic [TDATA_W+1:0] beat;
  assign beat = {axis_tdata, axis_tuser, axis_tlast};

  // Slots are served from the first line 0 after a reset on. Before it an
  // armed stream leaves the display's slots unanswered until its frame starts.
  logic locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else if (line_zero) begin
      locked_q <= 1'b1;
    end
  end

  a_slot_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      (locked_q && axis_tready && !axis_tvalid) [* HOLD_LIMIT] |=> !(axis_tready && !axis_tvalid))
  else $error("%m: TREADY held %0d cycles without a beat", HOLD_LIMIT + 1);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axis_tvalid && !axis_tready) |=> axis_tvalid && $stable(
      beat
  ))
  else $error("%m: TVALID or the beat changed before the transfer");

  // A line 0 leaves the beat on the port with at most the decision of slot
  // (1, 0), or else only the decision of slot (0, 0)
  a_restart_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart |=> (BEAT_COUNT_W'(queue_count) + BEAT_COUNT_W'(fetch_valid)
                   <= BEAT_COUNT_W'(1) + BEAT_COUNT_W'($past(
      restart_held
  ))))
  else $error("%m: beats from before line 0 kept past the restart");

  // A slot the stream did not place gets a bare background beat at once
  a_filler_bare :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_filler && axis_tready && !axis_tvalid) |=> axis_tvalid && !axis_tuser && !axis_tlast)
  else $error("%m: filler not offered in the next cycle, or offered with TUSER or TLAST");

  // ---------------------------------------------------------------------------
  // No frame in production: nothing left on the port for a slot never asked
  // ---------------------------------------------------------------------------
  // The display's line width is counted here from strobe to strobe, and the
  // line cut short by a reset is not counted
  logic [COORD_W-1:0] taken_count;
  logic [COORD_W-1:0] width_seen;
  logic               width_known;
  logic               counting;
  logic               first_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
      width_seen  <= '0;
      width_known <= 1'b0;
      counting    <= 1'b0;
      first_line  <= 1'b0;
    end else if (disp_line_start) begin
      taken_count <= COORD_W'(beat_taken);
      counting    <= 1'b1;
      first_line  <= line_zero;
      if (counting && (taken_count != '0)) begin
        width_seen  <= taken_count;
        width_known <= 1'b1;
      end
    end else if (beat_taken) begin
      taken_count <= taken_count + COORD_W'(1);
    end
  end

  // A line start never offers a beat ahead while no frame is in production
  a_idle_line_on_demand :
  assert property (@(posedge clk) disable iff (!rst_n)
      (disp_line_start && (((issue_active || flush) && !issue_live && issue_slot) || issue_filler))
      |-> axis_tready && !axis_tvalid)
  else $error("%m: beat offered ahead at a line start with no frame in production");

  // A beat offered ahead while no frame is in production is taken in its own
  // line, unless the display took fewer beats in it than in the line before.
  // Line 0 is exempt, because the display may have changed its mode there,
  // and line 1 takes what it leaves.
  a_idle_ahead_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (disp_line_start && counting && !first_line && axis_tvalid && shadow_ahead[0])
      |-> (taken_count != '0) && (!width_known || (taken_count < width_seen)))
  else
    $error(
        "%m: beat offered ahead with no frame in production left at the line end, %0d of %0d taken",
        taken_count,
        width_seen
    );

  // ---------------------------------------------------------------------------
  // Armed stream: no prepared pixel where the display may still ask
  // ---------------------------------------------------------------------------
  // A display in another mode than the active copy may ask for slots in the
  // copy's blanking. Its active lines follow line 0 without a gap, so a line
  // is safe once neither it nor the line before has seen TREADY. The line cut
  // short by a reset counts as asked.
  logic line_asked;
  logic line_before_asked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_asked        <= 1'b1;
      line_before_asked <= 1'b1;
    end else if (disp_line_start) begin
      line_asked        <= axis_tready;
      line_before_asked <= line_asked;
    end else if (axis_tready) begin
      line_asked <= 1'b1;
    end
  end

  a_armed_prepared_unasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state == ARMED) && !line_zero && axis_tvalid && shadow_prepared[0])
      |-> !axis_tready && !line_asked && !line_before_asked)
  else
    $error(
        "%m: armed stream offers a prepared pixel in a line with TREADY (%b %b %b)",
        axis_tready,
        line_asked,
        line_before_asked
    );

  // Beats of earlier slots are always among those held
  a_stale_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_count <= BEAT_COUNT_W'(queue_count) + BEAT_COUNT_W'(fetch_valid))
  else $error("%m: %0d stale beats counted, %0d held", stale_count, queue_count + fetch_valid);

  // Checked in reset, so no disable. An unknown TVALID is let through,
  // because a reset held from time zero reaches the flops at the first edge.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (axis_tvalid !== 1'b1))
  else $error("%m: TVALID high during reset");

  a_tvalid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(axis_tvalid))
  else $error("%m: TVALID unknown");

  a_tdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) axis_tvalid |-> !$isunknown(
      {axis_tdata, axis_tuser, axis_tlast}
  ))
  else $error("%m: beat unknown while TVALID is high");

  a_tdata_padding :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_tvalid |-> (axis_tdata[TDATA_W-1:PIXEL_W] == '0))
  else $error("%m: TDATA padding bits set");

  a_underflow_counted_live :
  assert property (@(posedge clk) disable iff (!rst_n) out_event_underflow |-> $past(
      (issue_background && issue_live && (issue_active || restart))
          || (restart && frame_eye_running)
  ))
  else $error("%m: underflow counted outside a frame in production");

endmodule

bind slv_stream_out slv_stream_out_check #(
    .MAX_WIDTH(MAX_WIDTH)
) u_stream_out_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .state              (state),
    .issue_live         (issue_live),
    .issue_active       (issue_active),
    .flush              (flush),
    .line_zero          (line_zero),
    .disp_line_start    (disp_line_start),
    .restart            (restart),
    .restart_held       (restart_held),
    .frame_eye_running  (frame_eye_running),
    .line_event         (line_event),
    .frame_done         (frame_done),
    .issue_slot         (issue_slot),
    .issue_filler       (issue_filler),
    .issue_background   (issue_background),
    .issue_row          (issue_row),
    .issue_col          (issue_col),
    .issue_row_ahead    (issue_row_ahead),
    .last_col           (last_col),
    .write_accept       (write_accept),
    .write_frame        (blend_out_tag.frame),
    .write_row          (blend_out_tag.row),
    .write_col          (blend_out_tag.col),
    .buffer_clear       (buffer_clear),
    .restart_frame      (frame_eye_frame_parity),
    .issue_pixel        (issue_pixel),
    .issue_slot_position(out_raygen_slot),
    .read_row_slot      (read_row_slot),
    .read_col           (read_col),
    .queue_count        (queue_count),
    .stale_count        (stale_count),
    .fetch_valid        (fetch_valid),
    .axis_tdata         (axis_tdata),
    .axis_tvalid        (axis_tvalid),
    .axis_tready        (axis_tready),
    .axis_tuser         (axis_tuser),
    .axis_tlast         (axis_tlast),
    .out_event_underflow(out_event_underflow)
);
