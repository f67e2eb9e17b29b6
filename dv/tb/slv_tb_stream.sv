// =============================================================================
// slv_tb_stream.sv : display pipe sink and pixel monitor of one eye
// =============================================================================

module slv_tb_stream
  import slv_pkg::*;
  import slv_tb_sb_pkg::*;
#(
    parameter int EYE = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               slot,
    input  logic               slot_active,
    input  logic [COORD_W-1:0] slot_col,
    input  logic [COORD_W-1:0] slot_row,
    input  int                 slot_frame,
    input  int                 h_active,
    input  int                 v_active,
    input  logic [TDATA_W-1:0] tdata,
    input  logic               tvalid,
    output logic               tready,
    input  logic               tuser,
    input  logic               tlast
);

  localparam int LAG_LIMIT = 4;

  typedef struct {
    int     frame;
    int     row;
    int     col;
    longint cycle;
    bit     underflow;
    bit     refilled;
  } tb_slot_t;

  tb_slot_t pending           [$];
  int       pending_count = 0;
  bit       in_run = 1'b0;
  bit       lost = 1'b1;
  int       lag_errors = 0;
  longint   transfers = 0;
  int       longest_lag = 0;

  assign tready = (pending_count != 0) || (slot === 1'b1 && slot_active === 1'b1);

  always @(posedge clk) begin
    tb_slot_t head;
    int       lag;

    // Position is unknown from a core reset to the next line 0
    if (!rst_n) begin
      pending.delete();
      lost   = 1'b1;
      in_run = 1'b0;
    end else begin
      if (slot === 1'b1 && slot_active === 1'b1) begin
        if (int'(slot_col) == 0 && pending.size() != 0 && !lost)
          sb.error($sformatf(
                   "eye %0d: %0d slots of row %0d were not served by the next line",
                   EYE,
                   pending.size(),
                   pending[0].row
                   ));
        if (int'(slot_col) == 0) pending.delete();
        if (int'(slot_col) == 0 && int'(slot_row) == 0) lost = 1'b0;
        head.frame = slot_frame;
        head.row = int'(slot_row);
        head.col = int'(slot_col);
        head.cycle = sb.cycle;
        head.underflow = 1'b0;
        head.refilled = 1'b0;
        pending.push_back(head);
      end

      // The head slot is served, or marked as underflow
      if (pending.size() != 0) begin
        head = pending[0];
        if (tvalid === 1'b1) begin
          pending.pop_front();
          transfers++;
          lag = int'(sb.cycle - head.cycle);
          if (lag > longest_lag) longest_lag = lag;
          if (!lost) check(head);
        end else begin
          if (tvalid !== 1'b0 && !lost)
            sb.error($sformatf("eye %0d: TVALID unknown with TREADY high", EYE));
          if (head.underflow && !head.refilled && !lost) begin
            sb.error($sformatf(
                     "eye %0d pixel (%0d, %0d): no background offered in the cycle after an underflow",
                     EYE,
                     head.col,
                     head.row
                     ));
            pending[0].refilled = 1'b1;
          end
          pending[0].underflow = 1'b1;
        end
      end
      if (pending.size() > LAG_LIMIT && !lost) begin
        lag_errors++;
        if (lag_errors <= 3)
          sb.error($sformatf(
                   "eye %0d: %0d slots waiting at row %0d, the stream has fallen behind",
                   EYE,
                   pending.size(),
                   pending[0].row
                   ));
      end
    end
    pending_count = pending.size();
  end

  // ---------------------------------------------------------------------------
  // Markers and pixel value
  // ---------------------------------------------------------------------------
  function automatic void check(input tb_slot_t s);
    bit run;
    bit framed;

    // While no frame is produced the stream is framed by the active copy,
    // so a display of another size gets markers of that copy's raster. An
    // immediate take replaces that copy some lines after ENABLE, so the
    // frame in which it was asked for is not judged by either copy.
    framed = sb.mode_of(s.frame) == MODE_PRODUCED ||
        (h_active == sb.timing.width && v_active == sb.timing.height && s.frame != sb.take_frame);
    if (framed && (tuser === 1'b1) != (s.row == 0 && s.col == 0))
      sb.error($sformatf("eye %0d pixel (%0d, %0d): TUSER %b", EYE, s.col, s.row, tuser));
    if (framed && (tlast === 1'b1) != (s.col == h_active - 1))
      sb.error($sformatf("eye %0d pixel (%0d, %0d): TLAST %b", EYE, s.col, s.row, tlast));
    run = in_run;
    sb.pixel(EYE, s.frame, s.row, s.col, tdata, s.underflow, run, sb.cycle);
    in_run = run;
  endfunction

endmodule
