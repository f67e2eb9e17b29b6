// =============================================================================
// slv_stream_order_props.sv : slot order proof harness of the stream output
// =============================================================================

module slv_stream_order_props
  import slv_pkg::*;
#(
    parameter int unsigned WIDTH   = 2,
    parameter int unsigned HEIGHT  = 2,
    parameter int unsigned V_TOTAL = 3
) (
    input logic           clk,
    input logic           rst_n,
    input logic           line_go,
    input logic           slot_go,
    input logic           take_go,
    input logic           take_running,
    input logic           head_go,
    input slv_pixel_tag_t head_tag_free
);

  localparam int unsigned LINE_W = $clog2(V_TOTAL);
  localparam int unsigned COL_W = $clog2(WIDTH + 1);
  localparam int unsigned PIXELS = WIDTH * HEIGHT;
  localparam int unsigned PIXEL_INDEX_W = $clog2(PIXELS + 1);
  localparam int unsigned HOLD_LIMIT = 3;
  localparam logic [PIXEL_W-1:0] BACKGROUND = PIXEL_W'(1) << (PIXEL_W - 1);

  // Pixel data names its frame count, row and column
  function automatic logic [PIXEL_W-1:0] pixel_code(input logic [1:0] count, input logic [3:0] row,
                                                    input logic [3:0] col);
    return PIXEL_W'({count, row, col});
  endfunction

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  slv_global_cfg_t               cdc_eye_global;
  logic                          frame_eye_running;
  logic                          frame_eye_frame_parity;
  logic                          disp_line_start;
  logic            [COORD_W-1:0] disp_line_index;
  logic                          blend_out_valid;
  slv_pixel_tag_t                blend_out_tag;
  logic            [PIXEL_W-1:0] blend_out_pixel;
  logic                          fetch_out_head_valid;
  slv_pixel_tag_t                fetch_out_head_tag;
  logic                          out_fetch_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [TDATA_W-1:0] axis_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          axis_tvalid;
  logic                          axis_tready;
  logic                          axis_tuser;
  logic                          axis_tlast;

  // Outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  slv_slot_t                     out_raygen_slot;
  slv_slot_t                     out_raygen_skip_slot;
  logic                          out_event_underflow;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_stream_out #(
      .MAX_WIDTH(WIDTH)
  ) u_stream (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cdc_eye_global        (cdc_eye_global),
      .frame_eye_running     (frame_eye_running),
      .frame_eye_size_hold   (1'b0),
      .frame_eye_frame_parity(frame_eye_frame_parity),
      .disp_line_start       (disp_line_start),
      .disp_line_index       (disp_line_index),
      .blend_out_valid       (blend_out_valid),
      .blend_out_tag         (blend_out_tag),
      .blend_out_pixel       (blend_out_pixel),
      .fetch_out_head_valid  (fetch_out_head_valid),
      .fetch_out_head_tag    (fetch_out_head_tag),
      .out_fetch_ready       (out_fetch_ready),
      .raygen_out_valid      (1'b0),
      .raygen_out_tag        ('0),
      .out_raygen_slot       (out_raygen_slot),
      .out_raygen_skip_slot  (out_raygen_skip_slot),
      .axis_tdata            (axis_tdata),
      .axis_tvalid           (axis_tvalid),
      .axis_tready           (axis_tready),
      .axis_tuser            (axis_tuser),
      .axis_tlast            (axis_tlast),
      .out_event_underflow   (out_event_underflow)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, fixed configuration
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    cdc_eye_global            = '0;
    cdc_eye_global.width      = COORD_W'(WIDTH);
    cdc_eye_global.height     = COORD_W'(HEIGHT);
    cdc_eye_global.v_total    = COORD_W'(V_TOTAL);
    cdc_eye_global.background = BACKGROUND;
  end

  // ---------------------------------------------------------------------------
  // Display
  // ---------------------------------------------------------------------------
  // Lines follow each other in order, and each active line offers its slots
  // one at a time, holding TREADY until the transfer. A line starts only once
  // every slot of the line before has been taken, and line 0 only after a take.
  // The display runs on through the core reset.
  logic [LINE_W-1:0] line_q;
  logic [ COL_W-1:0] slots_left_q;
  logic              ready_hold_q;
  logic [LINE_W-1:0] line_next;
  logic [ COL_W-1:0] slots_now;
  logic [LINE_W-1:0] line_now;
  logic              transfer;
  logic              take_done_q;

  assign line_next = (line_q == LINE_W'(V_TOTAL - 1)) ? '0 : line_q + LINE_W'(1);
  assign disp_line_start = line_go && (slots_left_q == '0) && !ready_hold_q &&
      ((line_next != '0) || take_done_q);
  assign disp_line_index = COORD_W'(line_next);
  assign line_now = disp_line_start ? line_next : line_q;
  assign slots_now       = disp_line_start ? ((32'(line_next) < HEIGHT) ? COL_W'(WIDTH) : '0)
                                           : slots_left_q;
  assign axis_tready = ready_hold_q || (slot_go && (slots_now != '0));
  assign transfer = axis_tready && axis_tvalid;

  always_ff @(posedge clk) begin
    line_q       <= line_now;
    slots_left_q <= slots_now - COL_W'(transfer);
    ready_hold_q <= axis_tready && !transfer;
  end

  always_comb begin
    if (!started_q) begin
      assume (32'(line_q) < V_TOTAL);
      assume ((32'(line_q) < HEIGHT) ? (slots_left_q <= COL_W'(WIDTH)) : (slots_left_q == '0));
      assume (!ready_hold_q || (slots_left_q != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Frame control and producer
  // ---------------------------------------------------------------------------
  // One take in each vertical blanking flips the parity and starts a frame,
  // whose pixels the producer offers in quad order. A released pixel leaves
  // the blend in the next cycle.
  logic           [              1:0] take_count_q;
  logic                               parity_q;
  logic                               running_q;
  logic           [PIXEL_INDEX_W-1:0] produced_q;
  logic                               take;
  logic           [      COORD_W-1:0] produce_row;
  logic           [      COORD_W-1:0] produce_col;
  logic                               release_head;
  logic                               blend_valid_q;
  slv_pixel_tag_t                     blend_tag_q;
  logic           [              1:0] blend_count_q;

  assign take = take_go && !take_done_q && (32'(line_q) >= HEIGHT) && !disp_line_start;

  always_comb begin
    logic [PIXEL_INDEX_W-1:0] pair;
    logic [PIXEL_INDEX_W-1:0] quad;
    pair        = produced_q / PIXEL_INDEX_W'(2 * WIDTH);
    quad        = (produced_q % PIXEL_INDEX_W'(2 * WIDTH)) / PIXEL_INDEX_W'(4);
    produce_row = COORD_W'(2 * pair) + COORD_W'(produced_q[1]);
    produce_col = COORD_W'(2 * quad) + COORD_W'(produced_q[0]);
  end

  assign frame_eye_frame_parity = parity_q;
  assign frame_eye_running      = running_q;
  assign fetch_out_head_valid   = head_go && running_q && (produced_q != PIXEL_INDEX_W'(PIXELS));

  always_comb begin
    fetch_out_head_tag       = head_tag_free;
    fetch_out_head_tag.frame = parity_q;
    fetch_out_head_tag.row   = produce_row;
    fetch_out_head_tag.col   = produce_col;
  end

  assign release_head = fetch_out_head_valid && out_fetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_count_q  <= '0;
      parity_q      <= 1'b0;
      running_q     <= 1'b0;
      produced_q    <= '0;
      take_done_q   <= 1'b0;
      blend_valid_q <= 1'b0;
    end else begin
      if (take) begin
        take_count_q <= take_count_q + 2'd1;
        parity_q     <= !parity_q;
        running_q    <= take_running;
        produced_q   <= '0;
      end else if (release_head) begin
        produced_q <= produced_q + PIXEL_INDEX_W'(1);
      end
      if (take) begin
        take_done_q <= 1'b1;
      end else if (disp_line_start && (line_next == '0)) begin
        take_done_q <= 1'b0;
      end
      blend_valid_q <= release_head;
    end
  end

  always_ff @(posedge clk) begin
    blend_tag_q   <= fetch_out_head_tag;
    blend_count_q <= take_count_q;
  end

  assign blend_out_valid = blend_valid_q;
  assign blend_out_tag   = blend_tag_q;
  assign blend_out_pixel = pixel_code(blend_count_q, blend_tag_q.row[3:0], blend_tag_q.col[3:0]);

  // ---------------------------------------------------------------------------
  // Expected slots
  // ---------------------------------------------------------------------------
  logic               locked_q;
  logic [        1:0] frame_count_q;
  logic               frame_live_q;
  logic [COORD_W-1:0] slot_row;
  logic [COORD_W-1:0] slot_col;
  logic [        1:0] hold_cycles_q;

  logic               line_zero;
  logic               locked_now;
  logic [        1:0] frame_count_now;
  logic               frame_live_now;

  // Slot (0, 0) may be taken in the cycle of the line 0 strobe
  assign line_zero       = disp_line_start && (line_next == '0);
  assign locked_now      = locked_q || line_zero;
  assign frame_count_now = line_zero ? take_count_q : frame_count_q;
  assign frame_live_now  = line_zero ? running_q : frame_live_q;
  assign slot_row        = COORD_W'(line_now);
  assign slot_col        = COORD_W'(WIDTH) - COORD_W'(slots_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q      <= 1'b0;
      frame_count_q <= '0;
      frame_live_q  <= 1'b0;
    end else if (line_zero) begin
      locked_q      <= 1'b1;
      frame_count_q <= take_count_q;
      frame_live_q  <= running_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cycles_q <= '0;
    end else if (ready_hold_q && !transfer) begin
      hold_cycles_q <= (hold_cycles_q == 2'd3) ? hold_cycles_q : hold_cycles_q + 2'd1;
    end else begin
      hold_cycles_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [PIXEL_W-1:0] beat_pixel;

  assign beat_pixel = axis_tdata[PIXEL_W-1:0];

  always_comb begin
    if (rst_n && started_q) begin
      a_slot_served : assert (hold_cycles_q < 2'(HOLD_LIMIT));
      if (transfer && locked_now) begin
        a_slot_user : assert (axis_tuser == ((slot_row == '0) && (slot_col == '0)));
        a_slot_last : assert (axis_tlast == (slot_col == COORD_W'(WIDTH - 1)));
        a_slot_pixel :
        assert ((beat_pixel == BACKGROUND) || (frame_live_now && (beat_pixel == pixel_code(
            frame_count_now, slot_row[3:0], slot_col[3:0]
        ))));
      end
    end
  end

endmodule
