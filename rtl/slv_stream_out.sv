// =============================================================================
// slv_stream_out.sv : pixel buffer and slot-locked AXI4-Stream output
// =============================================================================

module slv_stream_out
  import slv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1920
) (
    input logic                          clk,
    input logic                          rst_n,
    input slv_global_cfg_t               cdc_eye_global,
    input logic                          frame_eye_running,
    input logic                          frame_eye_size_hold,
    input logic                          frame_eye_frame_parity,
    input logic                          disp_line_start,
    input logic            [COORD_W-1:0] disp_line_index,

    // Pixels from the blend
    input logic                         blend_out_valid,
    input slv_pixel_tag_t               blend_out_tag,
    input logic           [PIXEL_W-1:0] blend_out_pixel,

    // Buffer space for the texel fetch head
    input  logic           fetch_out_head_valid,
    input  slv_pixel_tag_t fetch_out_head_tag,
    output logic           out_fetch_ready,

    // Pixels leaving the ray generator, for the flight measurement
    input logic           raygen_out_valid,
    input slv_pixel_tag_t raygen_out_tag,

    // Next slot, and the slot that decides row pair skips
    output slv_slot_t out_raygen_slot,
    output slv_slot_t out_raygen_skip_slot,

    // AXI4-Stream
    output logic [TDATA_W-1:0] axis_tdata,
    output logic               axis_tvalid,
    input  logic               axis_tready,
    output logic               axis_tuser,
    output logic               axis_tlast,

    output logic out_event_underflow
);

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned HELD_W = 3;

  typedef enum logic [1:0] {
    STREAM_WAIT,
    STREAM_ACTIVE,
    STREAM_ARMED
  } stream_state_e;

  typedef struct packed {
    logic [PIXEL_W-1:0] pixel;
    logic               user;
    logic               last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Frame and slot state
  // ---------------------------------------------------------------------------
  stream_state_e                  state;
  logic                           frame;
  logic                           live;
  logic          [    HELD_W-1:0] stale_count;
  logic          [   COORD_W-1:0] last_col;
  logic          [   COORD_W-1:0] last_row;
  logic          [   COORD_W-1:0] issue_row;
  logic          [   COORD_W-1:0] issue_col;
  logic          [ROW_SLOT_W-1:0] issue_row_slot;
  logic          [   COORD_W-1:0] issue_row_ahead;
  logic                           underflow_run;

  logic                           size_taken_q;
  logic          [   COORD_W-1:0] line_height_q;
  logic                           idle_active;
  logic                           finished_live;
  logic                           line_zero;
  logic                           line_resync;
  logic                           line_blank;
  logic                           line_event;
  logic                           armed_clean;
  logic                           flush;
  logic                           restart;
  logic                           hold_head;
  logic                           restart_held;
  logic                           restart_present;
  logic                           current_frame;
  logic                           issue_pixel;
  logic                           issue_background;
  logic                           issue_filler;
  logic                           issue_slot;
  logic                           underflow_cycle;
  logic                           issue_active;
  logic                           issue_live;
  logic                           slot_reached;
  logic                           last_slot_of_row;
  logic                           last_slot_of_frame;
  logic                           frame_done;
  logic                           buffer_out_present;
  logic                           beat_taken;
  logic          [    HELD_W-1:0] held_after;
  logic          [   COUNT_W-1:0] queue_count;
  logic                           fetch_valid;

  logic                           line_whole_q;
  logic          [   COORD_W-1:0] line_taken_q;
  logic          [   COORD_W-1:0] display_width_q;
  logic          [   COORD_W-1:0] line_beats_q;
  logic                           line_asked_q;
  logic                           first_line_q;
  logic                           line_open_q;
  logic                           row_closed_q;
  logic                           line_prepare_q;
  logic                           tready_before_q;
  logic                           line_trailing_q;
  logic                           idle_issue;
  logic                           idle_demand;
  logic                           idle_room;

  // Active lines other than 0 place a stream that has lost its position, and
  // blanking lines tell it that line 0 comes next. A stream with no frame in
  // production is placed at every line, so that a display size changed by an
  // immediate take applies from the next line start.
  //
  // Until the first take after a reset the active copy holds the reset size,
  // not the display's, so only line 0 places the stream. A display started
  // in its blanking then finds no beat offered for a line it never shows.
  // The first take flips the frame parity from its reset value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_taken_q <= 1'b0;
    end else if (frame_eye_frame_parity) begin
      size_taken_q <= 1'b1;
    end
  end

  // Lines are placed by the height of the frame on the display. After a take
  // at the take point, frame control holds the old height until line 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_height_q <= '0;
    end else if (!frame_eye_size_hold || line_zero) begin
      line_height_q <= cdc_eye_global.height;
    end
  end

  assign idle_active = (state == STREAM_ACTIVE) && !live;
  assign line_zero = disp_line_start && (disp_line_index == '0);
  assign line_resync = disp_line_start && size_taken_q
      && ((state != STREAM_ACTIVE) || idle_active)
      && (disp_line_index != '0) && (disp_line_index < line_height_q);
  assign line_blank = disp_line_start && size_taken_q && ((state == STREAM_WAIT) || idle_active)
      && (disp_line_index >= line_height_q);
  assign line_event = line_zero || line_resync || line_blank;

  // A stream armed for line 0 keeps what it has prepared, unless beats of
  // slots before line 0 are still held. Those exist only if the display let
  // slots pass without a transfer, so the stream starts over at slot (0, 0).
  assign armed_clean = (state == STREAM_ARMED) && (stale_count == '0);
  assign restart = line_zero && !armed_clean;
  assign flush = line_resync || line_blank || restart;

  // A beat offered on the port stays there until the display takes it, so a
  // flush keeps it, and at line 0 or a resync it fills the first slot.
  assign hold_head = flush && axis_tvalid;

  // The display may take the held beat with the strobe of line 0 and want
  // slot (1, 0) in the next cycle, so a restart that keeps a beat also
  // decides slot (1, 0) whenever its pixel is already there.
  assign restart_held = restart && hold_head;

  // Frame control flips the parity at each take, before the frame's line 0.
  // Until line 0 the finished frame keeps its parity in frame.
  assign current_frame = (state == STREAM_ACTIVE) ? frame : frame_eye_frame_parity;

  assign last_slot_of_row = (issue_col == last_col);
  assign last_slot_of_frame = last_slot_of_row && (issue_row == last_row);
  assign frame_done = issue_slot && last_slot_of_frame && issue_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= STREAM_WAIT;
      frame    <= 1'b0;
      live     <= 1'b0;
      last_col <= '0;
      last_row <= '0;
    end else if (line_event) begin
      last_col <= cdc_eye_global.width - COORD_W'(1);
      last_row <= cdc_eye_global.height - COORD_W'(1);
      if (line_zero) begin
        state <= STREAM_ACTIVE;
        frame <= frame_eye_frame_parity;
        live  <= frame_eye_running;
      end else if (line_resync) begin
        state <= STREAM_ACTIVE;
        live  <= 1'b0;
      end else begin
        state <= STREAM_ARMED;
      end
    end else if (frame_done) begin
      state    <= STREAM_ARMED;
      last_col <= cdc_eye_global.width - COORD_W'(1);
      last_row <= cdc_eye_global.height - COORD_W'(1);
    end else if (state != STREAM_ACTIVE) begin
      last_col <= cdc_eye_global.width - COORD_W'(1);
      last_row <= cdc_eye_global.height - COORD_W'(1);
    end
  end

  // A frame joined in mid-frame is never read, so its row slot can stay 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_row       <= '0;
      issue_col       <= '0;
      issue_row_slot  <= '0;
      issue_row_ahead <= COORD_W'(PIXEL_BUFFER_ROWS);
    end else if (flush || frame_done) begin
      issue_row <= line_resync ? disp_line_index : '0;
      if (restart || line_resync) begin
        issue_col <= COORD_W'(hold_head) + COORD_W'(issue_slot);
      end else begin
        issue_col <= '0;
      end
      issue_row_slot  <= '0;
      issue_row_ahead <= (line_resync ? disp_line_index : '0) + COORD_W'(PIXEL_BUFFER_ROWS);
    end else if (issue_slot) begin
      if (last_slot_of_row) begin
        issue_col <= '0;
        issue_row <= issue_row + COORD_W'(1);
        issue_row_ahead <= issue_row_ahead + COORD_W'(1);
        issue_row_slot <= (issue_row_slot == ROW_SLOT_W'(PIXEL_BUFFER_ROWS - 1)) ? '0
                                                                                 : issue_row_slot + ROW_SLOT_W'(1);
      end else begin
        issue_col <= issue_col + COORD_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underflow_run <= 1'b0;
    end else if (flush || frame_done) begin
      underflow_run <= restart && frame_eye_running && !issue_pixel;
    end else if (underflow_cycle) begin
      underflow_run <= 1'b1;
    end else if (issue_pixel || line_event) begin
      underflow_run <= 1'b0;
    end
  end

  // Beats of the finished frame, counted down as the display takes them
  assign held_after = HELD_W'(queue_count) + HELD_W'(fetch_valid) - HELD_W'(beat_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_count <= '0;
    end else if (line_blank) begin
      stale_count <= HELD_W'(hold_head && !beat_taken);
    end else if (flush) begin
      stale_count <= '0;
    end else if (frame_done) begin
      stale_count <= held_after + HELD_W'(1);
    end else if (beat_taken && (stale_count != '0)) begin
      stale_count <= stale_count - HELD_W'(1);
    end
  end

  assign out_raygen_slot = '{frame: current_frame, row: issue_row, col: issue_col};

  // ---------------------------------------------------------------------------
  // Behind
  // ---------------------------------------------------------------------------
  // The engine counts as behind from a background slot in production to the
  // end of the next row that has none, and never into a new frame.
  logic behind_q;
  logic row_background_q;
  logic slot_background;

  assign slot_background = issue_background && issue_live && issue_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_q         <= 1'b0;
      row_background_q <= 1'b0;
    end else if (flush || frame_done) begin
      behind_q         <= 1'b0;
      row_background_q <= 1'b0;
    end else if (issue_slot && last_slot_of_row) begin
      behind_q         <= row_background_q || slot_background;
      row_background_q <= 1'b0;
    end else if (slot_background) begin
      behind_q         <= 1'b1;
      row_background_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Skip slot
  // ---------------------------------------------------------------------------
  logic flight_active;
  logic flight_cancel;
  logic head_pop;

  assign flight_active = state == STREAM_ACTIVE;
  assign flight_cancel = flush || frame_done;
  assign head_pop      = fetch_out_head_valid && out_fetch_ready;

  slv_stream_flight u_flight (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stream_flight_active   (flight_active),
      .stream_flight_cancel   (flight_cancel),
      .stream_flight_behind   (behind_q),
      .stream_flight_slot     (out_raygen_slot),
      .stream_flight_width    (cdc_eye_global.width),
      .stream_flight_last_col (last_col),
      .raygen_flight_valid    (raygen_out_valid),
      .raygen_flight_tag      (raygen_out_tag),
      .fetch_flight_pop       (head_pop),
      .fetch_flight_tag       (fetch_out_head_tag),
      .flight_raygen_skip_slot(out_raygen_skip_slot)
  );

  // ---------------------------------------------------------------------------
  // Buffer writes
  // ---------------------------------------------------------------------------
  logic      write_accept;
  slv_slot_t write_slot;

  assign write_slot = '{
          frame: blend_out_tag.frame,
          row: blend_out_tag.row,
          col: blend_out_tag.col
      };

  // A pixel whose slot has been decided is dropped, and so is one released
  // before a line 0 that moved the stream back. Until line 0 only rows 0 to
  // 2 enter, so a restart at slot (0, 0) finds no row overwritten.
  //
  // Only a finished frame that was produced can leave late pixels. A frame
  // that was not produced may have taken the parity of an immediate take
  // whose frame comes next, as when the take follows slice 0's boundary.
  assign finished_live = (state == STREAM_ARMED) && live;

  always_comb begin
    if (state != STREAM_ACTIVE) begin
      write_accept = blend_out_valid && (blend_out_tag.frame == current_frame)
          && !(finished_live && (blend_out_tag.frame == frame))
          && (blend_out_tag.row < COORD_W'(PIXEL_BUFFER_ROWS));
    end else begin
      write_accept = blend_out_valid && (blend_out_tag.frame == current_frame)
          && ((blend_out_tag.row > issue_row)
              || ((blend_out_tag.row == issue_row) && (blend_out_tag.col >= issue_col)))
          && ((blend_out_tag.row < issue_row_ahead)
              || ((blend_out_tag.row == issue_row_ahead) && (blend_out_tag.col < issue_col)));
    end
  end

  // ---------------------------------------------------------------------------
  // Release of the texel fetch head
  // ---------------------------------------------------------------------------
  // Pixel (c, r) may enter once slot (c, r - 3) has been read. A pixel of
  // another frame is late and is released only to be dropped, and so is one
  // of the finished frame while the stream waits for line 0.
  //
  // The head's tag arrives late from the texel fetch, so the limit is formed
  // from registers alone and the tag meets one compare of row and column.
  logic [2*COORD_W-1:0] release_limit;

  assign release_limit = (state == STREAM_ACTIVE) ? {issue_row_ahead, issue_col}
                                                  : {COORD_W'(PIXEL_BUFFER_ROWS), COORD_W'(0)};

  always_comb begin
    logic head_late;
    head_late = (fetch_out_head_tag.frame != current_frame)
        || (finished_live && (fetch_out_head_tag.frame == frame));
    out_fetch_ready = fetch_out_head_valid
        && (head_late || ({fetch_out_head_tag.row, fetch_out_head_tag.col} < release_limit));
  end

  // ---------------------------------------------------------------------------
  // Pixel buffer
  // ---------------------------------------------------------------------------
  logic [   PIXEL_W-1:0] buffer_out_pixel;
  logic                  buffer_clear;
  logic [ROW_SLOT_W-1:0] read_row_slot;
  logic [   COORD_W-1:0] read_col;

  // Without a take the frame after a line 0 in mid-frame keeps the parity of
  // the one in flight, so none of the rows written so far can be trusted,
  // and such a restart must not read pixel (1, 0) either.
  assign buffer_clear = line_resync || frame_done || (restart && (state == STREAM_ACTIVE));

  assign read_row_slot = restart_held ? '0 : issue_row_slot;
  assign read_col = restart_held ? COORD_W'(1) : issue_col;

  slv_pixel_buffer #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_buffer (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .out_buffer_write          (write_accept),
      .out_buffer_write_slot     (write_slot),
      .out_buffer_write_pixel    (blend_out_pixel),
      .out_buffer_clear          (buffer_clear),
      .out_buffer_restart        (restart),
      .out_buffer_restart_frame  (frame_eye_frame_parity),
      .out_buffer_lookup_slot    (out_raygen_slot),
      .buffer_out_present        (buffer_out_present),
      .buffer_out_restart_present(restart_present),
      .out_buffer_read           (issue_pixel),
      .out_buffer_read_row_slot  (read_row_slot),
      .out_buffer_read_col       (read_col),
      .buffer_out_pixel          (buffer_out_pixel)
  );

  // ---------------------------------------------------------------------------
  // Slot decisions
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] ahead;
  logic               queue_credit;
  logic               fetch_background;
  logic               fetch_user;
  logic               fetch_last;

  assign beat_taken = axis_tvalid && axis_tready;
  assign ahead = queue_count + COUNT_W'(fetch_valid);
  assign queue_credit = (ahead < COUNT_W'(QUEUE_DEPTH));

  // The strobe of line 0 already decides the next slot of an armed stream,
  // because the display may want slot (0, 0) in the same cycle.
  assign issue_active = ((state == STREAM_ACTIVE) && !line_event) || (line_zero && armed_clean);
  assign issue_live = line_zero ? frame_eye_running : (live && !line_resync);

  // A slot is reached once every slot before it has gone or goes now
  assign slot_reached = (ahead == '0) || ((ahead == COUNT_W'(1)) && beat_taken);
  assign underflow_cycle = issue_active && issue_live && axis_tready && !axis_tvalid;

  // ---------------------------------------------------------------------------
  // Display lines while no frame is in production
  // ---------------------------------------------------------------------------
  // A beat offered ahead can never be withdrawn, and a display of another
  // size than the active copy may leave it on the port into a produced
  // frame. While stopped, and in lines that an armed stream does not place,
  // the stream therefore answers a line's first slot only on its TREADY, and
  // offers further beats ahead only up to the display's own line width,
  // measured from the transfers of earlier lines. Beyond the copy's row the
  // line gets fillers, never a beat of the next row.
  //
  // The width measured before line 0 may belong to the display's previous
  // mode, so line 0 drops the bound once the display asks for a slot beyond
  // it. Beats that line 0 leaves on the port go to line 1, which every
  // display shows.
  assign idle_issue = issue_active && !issue_live;
  assign idle_demand = axis_tready && !axis_tvalid;
  assign idle_room   = line_asked_q && !disp_line_start && queue_credit
      && (line_open_q || (line_beats_q < display_width_q));

  // A display whose TREADY is up in the cycle before a strobe is still
  // taking slots of the line before, because no line's first slot is asked
  // before its strobe. Such a display has fallen behind the stream's count
  // of lines, so the line is not measured and an armed stream offers it no
  // filler ahead, which it might leave on the port into line 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_before_q <= 1'b0;
      line_trailing_q <= 1'b1;
    end else begin
      tready_before_q <= axis_tready;
      if (disp_line_start) begin
        line_trailing_q <= tready_before_q;
      end
    end
  end

  // The slot delay moves a line's transfers after its strobe, but they end
  // before the next strobe, so counting from strobe to strobe gives the
  // display's width. A line without transfers keeps the width, and neither
  // the line cut short by a reset nor one that began behind is measured.
  // Until a line has been measured nothing is offered ahead, except in
  // line 0 once the display asks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_whole_q    <= 1'b0;
      line_taken_q    <= '0;
      display_width_q <= '0;
    end else if (disp_line_start) begin
      line_whole_q <= 1'b1;
      line_taken_q <= COORD_W'(beat_taken);
      if (line_whole_q && !line_trailing_q && (line_taken_q != '0)) begin
        display_width_q <= line_taken_q;
      end
    end else if (beat_taken) begin
      line_taken_q <= line_taken_q + COORD_W'(1);
    end
  end

  // Beats given to the current line, the one kept on the port included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_beats_q <= '0;
      line_asked_q <= 1'b0;
      first_line_q <= 1'b0;
      line_open_q  <= 1'b0;
    end else if (disp_line_start) begin
      line_beats_q <= COORD_W'(flush ? COUNT_W'(axis_tvalid) : ahead)
          + COORD_W'(issue_slot || issue_filler);
      line_asked_q <= axis_tready;
      first_line_q <= line_zero;
      line_open_q <= 1'b0;
    end else begin
      if (issue_slot || issue_filler) begin
        line_beats_q <= line_beats_q + COORD_W'(1);
      end
      if (axis_tready) begin
        line_asked_q <= 1'b1;
      end
      if (first_line_q && idle_issue && idle_demand && (line_beats_q >= display_width_q)) begin
        line_open_q <= 1'b1;
      end
    end
  end

  // An armed stream prepares beats ahead of TREADY only in a blanking line
  // of the active copy that follows a line without TREADY. A display still
  // in a taller mode after an immediate take asks for slots in the copy's
  // blanking, and would take a prepared beat there. Its active lines run on
  // from line 0, so the line after its last active line is the first safe
  // one. The line cut short by a reset counts as asked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_prepare_q <= 1'b0;
    end else if (disp_line_start) begin
      line_prepare_q <= line_whole_q && !line_asked_q && (disp_line_index >= line_height_q);
    end
  end

  // Rows follow lines only once the stream is placed at every line start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_closed_q <= 1'b0;
    end else if (line_event || frame_done) begin
      row_closed_q <= 1'b0;
    end else if (idle_issue && issue_slot && last_slot_of_row && size_taken_q) begin
      row_closed_q <= 1'b1;
    end
  end

  // Within a run each missing slot takes the background as it is reached,
  // one per clock, so a lost row cannot overrun the line. An armed stream
  // only prepares pixels that are already there, only while TREADY is low,
  // and only in a line that line_prepare_q allows and that the display has
  // not asked in so far. A TREADY before line 0 belongs to a slot that the
  // stream did not place, such as one of a display larger than the active
  // copy. It takes a filler, and an armed stream gives later slots of its
  // line fillers ahead by the idle rule, never a prepared pixel. A waiting
  // stream has not been placed since the reset and answers each TREADY alone,
  // because the display may still be catching up on the line the reset cut.
  // In a produced frame, a restart with nothing on the port gives slot (0, 0)
  // the background at once. One that keeps a beat leaves a missing pixel
  // (1, 0) to the next cycle, because slot (0, 0) already takes this cycle's
  // underflow count.
  always_comb begin
    issue_pixel      = 1'b0;
    issue_background = 1'b0;
    issue_filler     = 1'b0;
    if (issue_active) begin
      if (!issue_live) begin
        issue_background = !row_closed_q && (idle_demand || idle_room);
        issue_filler     = row_closed_q && (idle_demand || idle_room);
      end else if (underflow_cycle) begin
        issue_background = 1'b1;
      end else if (buffer_out_present) begin
        issue_pixel = queue_credit;
      end else begin
        issue_background = underflow_run && slot_reached;
      end
    end else if (restart) begin
      if (!frame_eye_running) begin
        issue_background = idle_demand;
      end else if (!hold_head) begin
        issue_background = 1'b1;
      end else begin
        issue_pixel = restart_present && (state != STREAM_ACTIVE);
      end
    end else if (line_resync) begin
      issue_background = idle_demand;
    end else if (!line_event) begin
      issue_filler = (state != STREAM_ACTIVE)
          && (idle_demand || (idle_room && (state == STREAM_ARMED) && !line_trailing_q));
      issue_pixel  = (state == STREAM_ARMED) && line_prepare_q && !line_asked_q
          && buffer_out_present && queue_credit && !axis_tready;
    end
  end

  assign issue_slot = issue_pixel || issue_background;

  // A restart costs slot (0, 0) its pixel, whatever fills it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_event_underflow <= 1'b0;
    end else begin
      out_event_underflow <= (issue_background && issue_live) || (restart && frame_eye_running);
    end
  end

  // ---------------------------------------------------------------------------
  // Fetched beat, one cycle after its decision
  // ---------------------------------------------------------------------------
  beat_t fetched_beat;

  // The frame and line marks reach the port while the queue is empty, so they
  // are reset with the valid to leave reset with known TUSER and TLAST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_user  <= 1'b0;
      fetch_last  <= 1'b0;
    end else begin
      fetch_valid <= issue_slot || issue_filler;
      if (issue_slot || issue_filler) begin
        fetch_user <= restart ? !hold_head
                              : (!flush && issue_slot && (issue_row == '0) && (issue_col == '0));
        fetch_last <= !flush && issue_slot && last_slot_of_row;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_slot || issue_filler) begin
      fetch_background <= !issue_pixel;
    end
  end

  assign fetched_beat = '{
          pixel: fetch_background ? cdc_eye_global.background : buffer_out_pixel,
          user: fetch_user,
          last: fetch_last
      };

  // ---------------------------------------------------------------------------
  // Output queue, oldest beat first
  // ---------------------------------------------------------------------------
  // A flush drops every beat but the one on the port, which moves to entry 0
  beat_t [QUEUE_DEPTH-1:0] queue;
  beat_t                   head_beat;
  logic                    fetch_taken;

  assign head_beat   = (queue_count != '0) ? queue[0] : fetched_beat;
  assign axis_tvalid = (queue_count != '0) || fetch_valid;
  assign fetch_taken = beat_taken && (queue_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else if (flush) begin
      queue_count <= COUNT_W'(hold_head && !beat_taken);
    end else begin
      queue_count <= queue_count - COUNT_W'(beat_taken && !fetch_taken)
          + COUNT_W'(fetch_valid && !fetch_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      queue[0] <= head_beat;
    end else begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        logic [COUNT_W-1:0] fill;
        fill = queue_count - COUNT_W'(beat_taken && !fetch_taken);
        if (fetch_valid && !fetch_taken && (fill == COUNT_W'(entry))) begin
          queue[entry] <= fetched_beat;
        end else if (beat_taken && !fetch_taken && (entry < QUEUE_DEPTH - 1)) begin
          queue[entry] <= queue[entry+1];
        end
      end
    end
  end

  assign axis_tdata = TDATA_W'(head_beat.pixel);
  assign axis_tuser = head_beat.user;
  assign axis_tlast = head_beat.last;

endmodule
