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
    output int                 slot_frame
);

  // Slots per line and lines per frame
  int h_total = 288;
  int h_active = 256;
  int v_total = 276;
  int v_active = 256;
  int rate_num = 351;
  int rate_den = 425;
  bit running = 1'b0;

  int phase = 0;
  int col = 0;
  int line = 0;
  int frame = 0;

  initial begin
    disp_line_start = 1'b0;
    disp_line_index = '0;
    slot            = 1'b0;
    slot_active     = 1'b0;
    slot_col        = '0;
    slot_row        = '0;
    slot_frame      = 0;
  end

  // Start at a given line, so that tests need not wait a whole frame
  task automatic start(input int first_line);
    line    = first_line;
    col     = 0;
    phase   = 0;
    running = 1'b1;
  endtask

  always @(posedge clk) begin
    disp_line_start <= 1'b0;
    slot            <= 1'b0;
    slot_active     <= 1'b0;
    if (running) begin
      phase = phase + rate_num;
      if (phase >= rate_den) begin
        phase = phase - rate_den;
        slot        <= 1'b1;
        slot_active <= (col < h_active) && (line < v_active);
        slot_col    <= COORD_W'(col);
        slot_row    <= COORD_W'(line);
        slot_frame  <= frame;
        if (col == 0) begin
          disp_line_start <= 1'b1;
          disp_line_index <= COORD_W'(line);
        end
        col = col + 1;
        if (col == h_total) begin
          col  = 0;
          line = line + 1;
          if (line == v_total) begin
            line  = 0;
            frame = frame + 1;
          end
        end
      end
    end
  end

endmodule
