// =============================================================================
// tb_top_uc4_dense_load.sv : four layers at one texel per pixel everywhere
// =============================================================================

module tb_top_uc4_dense_load #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  localparam int WIDTH = 256;
  localparam int H_TOTAL = 288;
  localparam real HALF_FOV = 50.0;
  localparam int VISIBLE = 4;

  // A square of side 3.7 d at distance d covers a tangent radius of 1.85,
  // the display's corners (1.69) with room for the eye yaw, the head motion
  // and any roll. Level-0 texels per pixel are then 344 x 2 tan(50 deg) /
  // (3.7 x 256) = 0.866 (LOD -0.21). Head motion of 0.5 degrees moves the
  // LOD by less than 0.05, so it stays outside the 1/8 band around level 0
  // and every level is checked exactly.
  localparam real SIDE_PER_METRE = 3.7;
  localparam int TEXELS = 344;

  // Display timing of set_display unless a run gives its own
  localparam int V_TOTAL = 276;
  localparam int LEAD_LINES = 11;
  localparam int LEAD_CYCLES = 600;
  localparam int POSE_WINDOW = 500;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("uc4_dense_load"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Bus load per slice
  // ---------------------------------------------------------------------------
  longint slice_beats = 0;
  longint slice_cycles = 0;
  real    busiest_slice = 0.0;
  int     busiest_row = -1;

  always @(posedge u_env.clk) begin
    if (u_env.disp_line_start === 1'b1 && int'(u_env.disp_line_index) % 32 == 0 &&
        int'(u_env.disp_line_index) <= u_env.height &&
        sb.mode_of(
            u_env.line_frame
        ) == MODE_PRODUCED) begin
      if (int'(u_env.disp_line_index) > 0 && slice_cycles > 0 &&
          real'(u_env.u_mem.beats - slice_beats) / slice_cycles > busiest_slice) begin
        busiest_slice = real'(u_env.u_mem.beats - slice_beats) / slice_cycles;
        busiest_row   = int'(u_env.disp_line_index) - 32;
      end
      slice_beats  = u_env.u_mem.beats;
      slice_cycles = 0;
    end
    slice_cycles++;
  end

  // First underflow, at the slot on the display when the count moves
  int first_underflow_cycle = -1;
  int first_underflow_row = -1;
  int first_underflow_col = -1;

  always @(posedge u_env.clk) begin
    if (first_underflow_cycle < 0 && sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0) begin
      first_underflow_cycle = int'(sb.cycle);
      first_underflow_row   = int'(u_env.slot_row);
      first_underflow_col   = int'(u_env.slot_col);
    end
  end

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  initial begin
    tb_layer_t layer;
    int        visible_index[VISIBLE];
    int        n;
    real       distance;
    int        texels;
    int        v_total;
    int        lead_lines;
    int        lead_cycles;
    int        pose_window;
    int        width;
    int        height;
    int        h_total;
    int        first_line;
    real       line_length;

    if (!$value$plusargs("texels=%d", texels)) texels = TEXELS;
    if (!$value$plusargs("v_total=%d", v_total)) v_total = V_TOTAL;
    if (!$value$plusargs("lead_lines=%d", lead_lines)) lead_lines = LEAD_LINES;
    if (!$value$plusargs("lead_cycles=%d", lead_cycles)) lead_cycles = LEAD_CYCLES;
    if (!$value$plusargs("pose_window=%d", pose_window)) pose_window = POSE_WINDOW;
    if (!$value$plusargs("width=%d", width)) width = WIDTH;
    if (!$value$plusargs("height=%d", height)) height = width;
    if (!$value$plusargs("h_total=%d", h_total)) h_total = H_TOTAL;

    u_env.reset_all();
    u_env.set_display(width, height, h_total, v_total, lead_lines, lead_cycles, pose_window);
    u_env.set_optics(HALF_FOV);

    // Rectilinear lens in place of the distorted one, so that the texel
    // density is the same at every pixel
    sb.memory.write_grid(u_env.GRID_BASE_LEFT, width, height, HALF_FOV, 0.04, 0.0, 0.0,
                         u_env.EYE_CANT);
    sb.memory.write_grid(u_env.GRID_BASE_RIGHT, width, height, HALF_FOV, -0.04, 0.0, 0.0,
                         -u_env.EYE_CANT);
    u_env.set_background(30'h0040_1004);

    // Four full-view layers, nearest with the highest index, rolled 0 to
    // 45 degrees, formats alternating, all but the back one translucent
    // so that none is culled
    for (int k = 0; k < VISIBLE; k++) visible_index[k] = k * (MAX_LAYERS / VISIBLE);
    for (int k = 0; k < VISIBLE; k++) begin
      distance = 2.6 - 0.2 * k;
      layer = u_env.quad(
          pose_facing(
              distance, 0.0, 0.0, 0.0, 0.0, 15.0 * k
          ),
          SIDE_PER_METRE * distance,
          SIDE_PER_METRE * distance,
          texels,
          texels,
          80 + k,
          (k % 2) ? FMT_RGB10A2 : FMT_RGBA8,
          k != 0,
          k == 2
      );
      u_env.write_layer(visible_index[k], layer);
    end

    // The other layers face the eye from behind the head, so no cell lists them
    n = 0;
    for (int index = 0; index < MAX_LAYERS; index++) begin
      if (index % (MAX_LAYERS / VISIBLE) != 0) begin
        layer = u_env.quad(
            pose_facing(
                2.0, 150.0 + 5.0 * n, -20.0 + 4.0 * n, 0.0, 0.0, 7.0 * n
            ),
            1.0,
            0.8,
            64,
            48,
            90 + n,
            n % 3,
            1'b1,
            1'b0
        );
        u_env.write_layer(index, layer);
        n++;
      end
    end
    u_env.commit();
    line_length = real'(h_total) * u_env.u_display.rate_den / u_env.u_display.rate_num;

    // Slow memory with read backpressure
    u_env.u_mem.latency_min = 100;
    u_env.u_mem.latency_max = 425;
    u_env.u_mem.ar_stall_percent = 20;
    u_env.u_mem.r_gap_percent = 10;
    void'($value$plusargs("r_gap=%d", u_env.u_mem.r_gap_percent));
    void'($value$plusargs("ar_stall=%d", u_env.u_mem.ar_stall_percent));
    u_env.u_pose.max_angle = 0.5;
    u_env.u_pose.max_shift = 0.01;
    if (!$value$plusargs("first_line=%d", first_line)) first_line = 250;
    u_env.start(first_line);
    u_env.wait_frames(1);
    u_env.stop();

    // Verdict
    if (sb.expect_drops_high[0] + sb.expect_drops_high[1] != 0)
      sb.error("the scene itself lists more than four layers in some cell");
    $display("FIGURE read backpressure: AR ready withheld %0d%% of cycles, R idle %0d%% of cycles",
             u_env.u_mem.ar_stall_percent, u_env.u_mem.r_gap_percent);
    $display("FIGURE busiest slice: rows %0d to %0d, occupancy %0.1f%%, AR held %0d cycles",
             busiest_row, busiest_row + 31, 100.0 * busiest_slice, u_env.u_mem.ar_stall_cycles);
    $display(
        "FIGURE lead %0d cycles at lines of %0.2f cycles, %0d level-0 texels per side (%0.3f per pixel)",
        int'(lead_lines * line_length - lead_cycles), line_length, texels, texels * 2.0 * $tan
        (HALF_FOV * 3.14159265 / 180.0) / (SIDE_PER_METRE * width));
    for (int e = 0; e < EYES; e++) begin
      n = 0;
      for (int f = 0; f <= u_env.line_frame; f++) n += sb.filled_in_row(e, f, 0);
      $display("FIGURE eye %0d: %0d slots of row 0 filled, %0d underflow cycles in all", e, n,
               sb.underflow_cycles[e]);
    end
    if (first_underflow_cycle >= 0)
      $display(
          "FIGURE first underflow near pixel (%0d, %0d) at cycle %0d",
          first_underflow_col,
          first_underflow_row,
          first_underflow_cycle
      );
    u_env.check_counters();
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0)
      sb.error($sformatf(
               "%0d underflow cycles, target 0", sb.underflow_cycles[0] + sb.underflow_cycles[1]));
    sb.check_accuracy(2 * width * height);
    u_env.finish();
  end

endmodule
