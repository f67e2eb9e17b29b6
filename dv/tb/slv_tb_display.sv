// =============================================================================
// slv_tb_display.sv : display timing generator with fractional pixel slots
// =============================================================================

module slv_tb_display
  import slv_pkg::*;
(
    input  logic               clk,
    output logic               disp_line_start,
    output logic [COORD_W-1:0] disp_line_index,
    output logic               slot,
    output logic               slot_active,
    output logic [COORD_W-1:0] slot_col,
    output logic [COORD_W-1:0] slot_row,
    output int                 slot_frame,
    output int                 line_frame
);

  // Slots per line and lines per frame
  int h_total = 288;
  int h_active = 256;
  int v_total = 276;
  int v_active = 256;
  int rate_num = 351;
  int rate_den = 425;
  bit running = 1'b0;

  // Cycles from a line-start strobe to the slot of the line's first pixel
  int slot_delay = 0;

  int phase = 0;
  int col = 0;
  int line = 0;
  int frame = 0;

  // Display mode waiting for the next line 0
  bit mode_waiting = 1'b0;
  int next_h_active;
  int next_v_active;
  int next_v_total;

  initial begin
    disp_line_start = 1'b0;
    disp_line_index = '0;
    slot            = 1'b0;
    slot_active     = 1'b0;
    slot_col        = '0;
    slot_row        = '0;
    slot_frame      = 0;
    line_frame      = 0;
  end

  // Start at a given line, so that tests need not wait a whole frame
  task automatic start(input int first_line);
    line    = first_line;
    col     = 0;
    phase   = 0;
    running = 1'b1;
  endtask

  // A new mode takes effect at the display's own next line 0, as a panel
  // changes mode between frames, whatever the block's copy holds then
  task automatic change_mode(input int width, input int height, input int total_lines);
    next_h_active = width;
    next_v_active = height;
    next_v_total  = total_lines;
    mode_waiting  = 1'b1;
  endtask

  typedef struct {
    logic               valid;
    logic               active;
    logic [COORD_W-1:0] col;
    logic [COORD_W-1:0] row;
    int                 frame;
  } tb_slot_t;

  tb_slot_t delayed[$];
  tb_slot_t next_slot;

  always @(posedge clk) begin
    disp_line_start <= 1'b0;
    next_slot.valid  = 1'b0;
    next_slot.active = 1'b0;
    if (running) begin
      phase = phase + rate_num;
      if (phase >= rate_den) begin
        phase = phase - rate_den;
        next_slot.valid = 1'b1;
        next_slot.active = (col < h_active) && (line < v_active);
        next_slot.col = COORD_W'(col);
        next_slot.row = COORD_W'(line);
        next_slot.frame = frame;
        if (col == 0) begin
          disp_line_start <= 1'b1;
          disp_line_index <= COORD_W'(line);
          line_frame      <= frame;
        end
        col = col + 1;
        if (col == h_total) begin
          col  = 0;
          line = line + 1;
          if (line == v_total) begin
            line  = 0;
            frame = frame + 1;
            if (mode_waiting) begin
              h_active     = next_h_active;
              v_active     = next_v_active;
              v_total      = next_v_total;
              mode_waiting = 1'b0;
            end
          end
        end
      end
    end

    // Slots follow the strobe by the given number of cycles
    delayed.push_back(next_slot);
    while (delayed.size() > slot_delay + 1) void'(delayed.pop_front());
    if (delayed.size() == slot_delay + 1) begin
      slot        <= delayed[0].valid;
      slot_active <= delayed[0].active;
      slot_col    <= delayed[0].col;
      slot_row    <= delayed[0].row;
      slot_frame  <= delayed[0].frame;
    end else begin
      slot        <= 1'b0;
      slot_active <= 1'b0;
    end
  end

endmodule
