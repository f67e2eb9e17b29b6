// =============================================================================
// slv_tb_env.sv : top-level harness with the models around the block
// =============================================================================

module slv_tb_env
  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;
#(
    parameter int    MAX_LAYERS      = 16,
    parameter int    LANES_PER_EYE   = 4,
    parameter int    CACHE_KIB       = 32,
    parameter int    MAX_WIDTH       = 1920,
    parameter string TEST_NAME       = "test",
    parameter int    WATCHDOG_CYCLES = 2_000_000
);

  // Only cycles matter, so time units are left at the default. The APB
  // clock runs 3.4 times slower than the core clock unless a test gives
  // another half period, which may have a fraction.
  localparam int CLK_HALF = 5;
  localparam int PCLK_HALF = 17;

  localparam longint unsigned GRID_BASE_LEFT = 40'h10_0000_0000;
  localparam longint unsigned GRID_BASE_RIGHT = 40'h10_0010_0000;
  localparam longint unsigned TEXTURE_AREA = 40'h20_0000_0000;
  localparam real EYE_CANT = 0.01;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  int   reset_cycles = 0;

  always #(CLK_HALF) clk = !clk;

  // Each pclk edge falls on the time unit nearest to its exact time
  real pclk_half = PCLK_HALF;

  initial begin
    longint edges;
    longint edge_time;
    longint next_time;
    real    half;
    if ($value$plusargs("pclk_half=%f", half)) pclk_half = half;
    edges = 0;
    edge_time = 0;
    forever begin
      edges++;
      next_time = longint'(edges * pclk_half);
      #(next_time - edge_time);
      edge_time = next_time;
      pclk = !pclk;
    end
  end

  // ---------------------------------------------------------------------------
  // Block ports
  // ---------------------------------------------------------------------------
  logic      [APB_ADDR_W-1:0] apb_paddr;
  logic                       apb_psel;
  logic                       apb_penable;
  logic                       apb_pwrite;
  logic      [APB_DATA_W-1:0] apb_pwdata;
  logic      [           3:0] apb_pstrb;
  logic      [           2:0] apb_pprot;
  logic      [APB_DATA_W-1:0] apb_prdata;
  logic                       apb_pready;
  logic                       apb_pslverr;
  logic                       irq;
  logic                       pose_valid;
  logic                       pose_ready;
  slv_pose_t                  pose_data;
  logic                       disp_line_start;
  logic      [   COORD_W-1:0] disp_line_index;
  logic      [  AXI_ID_W-1:0] axi_arid;
  logic      [    ADDR_W-1:0] axi_araddr;
  logic      [ AXI_LEN_W-1:0] axi_arlen;
  logic      [           2:0] axi_arsize;
  logic      [           1:0] axi_arburst;
  logic                       axi_arlock;
  logic      [           3:0] axi_arcache;
  logic      [           2:0] axi_arprot;
  logic      [           3:0] axi_arqos;
  logic                       axi_arvalid;
  logic                       axi_arready;
  logic      [  AXI_ID_W-1:0] axi_rid;
  logic      [AXI_DATA_W-1:0] axi_rdata;
  logic      [           1:0] axi_rresp;
  logic                       axi_rlast;
  logic                       axi_rvalid;
  logic                       axi_rready;
  logic      [   TDATA_W-1:0] left_tdata;
  logic                       left_tvalid;
  logic                       left_tready;
  logic                       left_tuser;
  logic                       left_tlast;
  logic      [   TDATA_W-1:0] right_tdata;
  logic                       right_tvalid;
  logic                       right_tready;
  logic                       right_tuser;
  logic                       right_tlast;

  logic                       slot;
  logic                       slot_active;
  logic      [   COORD_W-1:0] slot_col;
  logic      [   COORD_W-1:0] slot_row;
  int                         slot_frame;
  int                         line_frame;

  // A synthesized netlist has its build fixed and no parameters left
  slv_top
`ifndef SLV_TB_NETLIST
  #(
      .MAX_LAYERS   (MAX_LAYERS),
      .LANES_PER_EYE(LANES_PER_EYE),
      .CACHE_KIB    (CACHE_KIB),
      .MAX_WIDTH    (MAX_WIDTH)
  )
`endif
  u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .apb_paddr      (apb_paddr),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .pose_valid     (pose_valid),
      .pose_ready     (pose_ready),
      .pose_data      (pose_data),
      .disp_line_start(disp_line_start),
      .disp_line_index(disp_line_index),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arlock     (axi_arlock),
      .axi_arcache    (axi_arcache),
      .axi_arprot     (axi_arprot),
      .axi_arqos      (axi_arqos),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .left_tdata     (left_tdata),
      .left_tvalid    (left_tvalid),
      .left_tready    (left_tready),
      .left_tuser     (left_tuser),
      .left_tlast     (left_tlast),
      .right_tdata    (right_tdata),
      .right_tvalid   (right_tvalid),
      .right_tready   (right_tready),
      .right_tuser    (right_tuser),
      .right_tlast    (right_tlast)
  );

  // ---------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------
  slv_tb_apb u_apb (
      .pclk       (pclk),
      .presetn    (presetn),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  slv_tb_pose u_pose (
      .clk       (clk),
      .rst_n     (rst_n),
      .pose_valid(pose_valid),
      .pose_ready(pose_ready),
      .pose_data (pose_data)
  );

  slv_tb_display u_display (
      .clk            (clk),
      .disp_line_start(disp_line_start),
      .disp_line_index(disp_line_index),
      .slot           (slot),
      .slot_active    (slot_active),
      .slot_col       (slot_col),
      .slot_row       (slot_row),
      .slot_frame     (slot_frame),
      .line_frame     (line_frame)
  );

  slv_tb_stream #(
      .EYE(0)
  ) u_left (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .slot_active(slot_active),
      .slot_col   (slot_col),
      .slot_row   (slot_row),
      .slot_frame (slot_frame),
      .h_active   (u_display.h_active),
      .v_active   (u_display.v_active),
      .tdata      (left_tdata),
      .tvalid     (left_tvalid),
      .tready     (left_tready),
      .tuser      (left_tuser),
      .tlast      (left_tlast)
  );

  slv_tb_stream #(
      .EYE(1)
  ) u_right (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .slot_active(slot_active),
      .slot_col   (slot_col),
      .slot_row   (slot_row),
      .slot_frame (slot_frame),
      .h_active   (u_display.h_active),
      .v_active   (u_display.v_active),
      .tdata      (right_tdata),
      .tvalid     (right_tvalid),
      .tready     (right_tready),
      .tuser      (right_tuser),
      .tlast      (right_tlast)
  );

  slv_tb_axi_mem #(
      .LANES(LANES_PER_EYE)
  ) u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock (axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arqos  (axi_arqos),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready)
  );

  // Lane samples, probed inside each eye. A netlist has no lane ports left
  // to probe, so there only the stream is compared.
`ifndef SLV_TB_NETLIST
  for (genvar e = 0; e < EYES; e++) begin : g_probe_eye
    for (genvar l = 0; l < LANES_PER_EYE; l++) begin : g_probe_lane
      slv_tb_lane_probe #(
          .EYE (e),
          .LANE(l)
      ) u_probe (
          .clk   (clk),
          .rst_n (rst_n),
          .valid (u_dut.g_eye[e].u_eye.g_lane[l].u_lane.lane_fetch_valid),
          .tag   (u_dut.g_eye[e].u_eye.g_lane[l].u_lane.lane_fetch_tag),
          .sample(u_dut.g_eye[e].u_eye.g_lane[l].u_lane.lane_fetch_sample)
      );
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Scoreboard clocking
  // ---------------------------------------------------------------------------
  function automatic void build();
    if (sb == null) sb = new(MAX_LAYERS, LANES_PER_EYE, TEST_NAME);
  endfunction

  // The first slot of a line comes with its line-start strobe unless a test
  // asks for a later one
  initial begin
    int delay;
    build();
    if ($value$plusargs("slot_delay=%d", delay)) u_display.slot_delay = delay;
  end

  // The cycle number changes on the falling edge, so every rising-edge
  // process reads the same value.
  always @(negedge clk) sb.cycle++;

  always @(posedge clk) begin
    if (disp_line_start === 1'b1) sb.line_start(line_frame, int'(disp_line_index));
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (rst_n) sb.pose_cycle(pose_valid, pose_ready, pose_data);
    else if (reset_cycles > 1 && pose_ready !== 1'b0)
      sb.error("pose_ready high during a core reset");
  end

  // Frame and pixel-slot time of produced frames, for bus occupancy
  always @(posedge clk) begin
    if (sb.mode_of(slot_frame) == MODE_PRODUCED) sb.produced_cycles++;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    sb.error($sformatf("watchdog: the test did not end within %0d cycles", WATCHDOG_CYCLES));
    finish();
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic assert_resets();
    build();
    rst_n   = 1'b0;
    presetn = 1'b0;
    sb.core_reset(1'b1);
    sb.apb_reset();
  endtask

  // The APB side leaves reset first
  task automatic release_resets();
    @(negedge pclk) presetn = 1'b1;
    @(negedge clk) rst_n = 1'b1;
    sb.core_reset(1'b0);
  endtask

  task automatic reset_all();
    assert_resets();
    repeat (20) @(posedge pclk);
    release_resets();
  endtask

  task automatic core_reset(input int cycles);
    @(negedge clk) rst_n = 1'b0;
    sb.core_reset(1'b1);
    repeat (cycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    sb.core_reset(1'b0);
  endtask

  task automatic apb_reset(input int cycles);
    @(negedge pclk) presetn = 1'b0;
    sb.apb_reset();
    repeat (cycles) @(posedge pclk);
    @(negedge pclk) presetn = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Display and global registers
  // ---------------------------------------------------------------------------
  int width = 256;
  int height = 256;

  // Timing at the defaults of the tests: 288 slots per line, 276 lines
  task automatic set_display(input int display_width = 256, input int display_height = 256,
                             input int h_total = 288, input int v_total = 276,
                             input int lead_lines = 11, input int lead_cycles = 600,
                             input int pose_window = 500);
    width = display_width;
    height = display_height;
    u_display.h_total = h_total;
    u_display.h_active = display_width;
    u_display.v_total = v_total;
    u_display.v_active = display_height;
    u_pose.window_cycles = pose_window;
    u_apb.write(REG_DISPLAY_SIZE, {4'h0, 12'(display_height), 4'h0, 12'(display_width)});
    u_apb.write(REG_V_TOTAL, 32'(v_total));
    u_apb.write(REG_LEAD_LINES, 32'(lead_lines));
    u_apb.write(REG_LEAD_CYCLES, 32'(lead_cycles));
    u_apb.write(REG_POSE_WINDOW, 32'(pose_window));
  endtask

  task automatic set_background(input logic [29:0] colour);
    u_apb.write(REG_BACKGROUND, {2'b00, colour});
  endtask

  task automatic write_position(input logic [APB_ADDR_W-1:0] address, input real x, input real y,
                                input real z);
    u_apb.write(address, real_to_fp32(x));
    u_apb.write(address + 4, real_to_fp32(y));
    u_apb.write(address + 8, real_to_fp32(z));
  endtask

  // Lens grids for both eyes, at an offset from the usual bases, each eye
  // canted outward by EYE_CANT radians about y
  task automatic set_grids(input real half_fov = 50.0, input real k1 = 0.15,
                           input longint unsigned offset = 0);
    sb.memory.write_grid(GRID_BASE_LEFT + offset, width, height, half_fov, 0.04, k1, 0.03,
                         EYE_CANT);
    sb.memory.write_grid(GRID_BASE_RIGHT + offset, width, height, half_fov, -0.04, k1, 0.03,
                         -EYE_CANT);
    u_apb.write(REG_GRID_BASE_LEFT_LO, 32'(GRID_BASE_LEFT + offset));
    u_apb.write(REG_GRID_BASE_LEFT_HI, 32'((GRID_BASE_LEFT + offset) >> 32));
    u_apb.write(REG_GRID_BASE_RIGHT_LO, 32'(GRID_BASE_RIGHT + offset));
    u_apb.write(REG_GRID_BASE_RIGHT_HI, 32'((GRID_BASE_RIGHT + offset) >> 32));
  endtask

  // Lens grids and the eye positions of a 64 mm head
  task automatic set_optics(input real half_fov = 50.0);
    set_grids(half_fov);
    write_position(REG_EYE_POSITION_LEFT, -0.032, 0.0, 0.0);
    write_position(REG_EYE_POSITION_RIGHT, 0.032, 0.0, 0.0);
  endtask

  // ---------------------------------------------------------------------------
  // Textures and layers
  // ---------------------------------------------------------------------------
  longint unsigned next_texture = TEXTURE_AREA;

  function automatic int full_chain(input int w0, input int h0);
    int levels;
    levels = 1;
    while ((w0 >> levels) > 0 || (h0 >> levels) > 0) levels++;
    return (levels > LEVEL_LIMIT) ? LEVEL_LIMIT : levels;
  endfunction

  function automatic longint unsigned add_texture(input int w0, input int h0, input int levels,
                                                  input int seed, input int format);
    longint unsigned base;
    base = next_texture;
    sb.memory.write_texture(base, w0, h0, levels, seed, format);
    next_texture += (longint'(texture_lines(w0, h0, levels)) * 128 + 4095) & ~longint'(4095);
    return base;
  endfunction

  // Two panels over an opaque back layer that fills the view
  task automatic write_light_scene();
    tb_layer_t back;
    tb_layer_t panel;
    tb_layer_t glass;
    back = quad(pose_facing(3.0, 0.0, 0.0, 0.0, 0.0, 0.0), 12.0, 12.0, 256, 256, 71);
    panel = quad(pose_facing(2.0, 6.0, 3.0, 15.0, -10.0, 5.0), 1.2, 0.9, 120, 90, 72);
    glass = quad(
        pose_facing(
            1.6, -5.0, -4.0, -10.0, 20.0, -8.0
        ),
        0.9,
        0.8,
        96,
        80,
        73,
        FMT_RGBA8_SRGB,
        1'b1,
        1'b0
    );
    write_layer(0, back);
    write_layer(1, panel);
    write_layer(MAX_LAYERS - 1, glass);
  endtask

  task automatic write_layer(input int n, input tb_layer_t layer);
    logic      [APB_ADDR_W-1:0] base;
    slv_pose_t                  bits;
    base = REG_LAYER_BASE + LAYER_STRIDE * n;
    bits = pose_to_bits(layer.pose);
    u_apb.write(base + 4, bits.orientation.x);
    u_apb.write(base + 8, bits.orientation.y);
    u_apb.write(base + 12, bits.orientation.z);
    u_apb.write(base + 16, bits.orientation.w);
    u_apb.write(base + 20, bits.position.x);
    u_apb.write(base + 24, bits.position.y);
    u_apb.write(base + 28, bits.position.z);
    u_apb.write(base + 32, real_to_fp32(layer.size_a));
    u_apb.write(base + 36, real_to_fp32(layer.size_b));
    u_apb.write(base + 40, real_to_fp32(layer.size_c));
    u_apb.write(base + 44, {layer.tex_base[31:7], 7'h0});
    u_apb.write(base + 48, {24'h0, layer.tex_base[39:32]});
    u_apb.write(base + 52, {3'h0, 13'(layer.h0), 3'h0, 13'(layer.w0)});
    u_apb.write(base, {
                8'(int'(layer.lod_bias * 16.0)),
                4'h0,
                4'(layer.levels),
                6'h0,
                2'(layer.format),
                1'b0,
                layer.use_alpha,
                layer.straight_alpha,
                layer.eye_mask,
                layer.head_locked,
                layer.cylinder,
                layer.enable
                });
  endtask

  task automatic disable_layer(input int n);
    u_apb.write(REG_LAYER_BASE + LAYER_STRIDE * n, 32'h0);
  endtask

  // A world-locked quad with its own texture
  function automatic tb_layer_t quad(input tb_pose_t pose, input real quad_width,
                                     input real quad_height, input int w0, input int h0,
                                     input int seed, input int format = FMT_RGBA8,
                                     input bit use_alpha = 1'b0, input bit straight = 1'b0);
    tb_layer_t layer;
    layer.enable = 1'b1;
    layer.cylinder = 1'b0;
    layer.head_locked = 1'b0;
    layer.eye_mask = 2'b11;
    layer.straight_alpha = straight;
    layer.use_alpha = use_alpha;
    layer.format = format;
    layer.levels = full_chain(w0, h0);
    layer.lod_bias = 0.0;
    layer.pose = pose;
    layer.size_a = quad_width;
    layer.size_b = quad_height;
    layer.size_c = 0.0;
    layer.w0 = w0;
    layer.h0 = h0;
    layer.tex_base = add_texture(w0, h0, layer.levels, seed, format);
    return layer;
  endfunction

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * ($urandom % 10001) / 10000.0;
  endfunction

  // A randomly placed and tilted world-locked quad
  function automatic tb_layer_t random_quad(input int seed, input real nearest = 1.3,
                                            input real farthest = 3.0);
    tb_layer_t layer;
    layer = quad(
        pose_facing(
            uniform(
                nearest, farthest
            ),
            uniform(
                -25.0, 25.0
            ),
            uniform(
                -20.0, 20.0
            ),
            uniform(
                -35.0, 35.0
            ),
            uniform(
                -35.0, 35.0
            ),
            uniform(
                -20.0, 20.0)
        ),
        uniform(
            0.6, 1.6
        ),
        uniform(
            0.5, 1.3
        ),
        48 + int'($urandom % 200),
        40 + int'($urandom % 160),
        seed,
        int'($urandom % 3),
        1'($urandom),
        1'($urandom)
    );
    layer.lod_bias = real'(int'($urandom % 33) - 16) / 16.0;
    return layer;
  endfunction

  // A world-locked cylinder with its own texture
  function automatic tb_layer_t cylinder(input tb_pose_t pose, input real radius,
                                         input real central_angle, input real aspect, input int w0,
                                         input int h0, input int seed, input int format = FMT_RGBA8,
                                         input bit use_alpha = 1'b0, input bit straight = 1'b0);
    tb_layer_t layer;
    layer = quad(pose, radius, central_angle, w0, h0, seed, format, use_alpha, straight);
    layer.cylinder = 1'b1;
    layer.size_c = aspect;
    return layer;
  endfunction

  task automatic commit();
    u_apb.write(REG_COMMIT, 32'h1);
  endtask

  task automatic enable(input bit value);
    u_apb.write(REG_CTRL, {31'h0, value});
  endtask

  // ---------------------------------------------------------------------------
  // Running frames
  // ---------------------------------------------------------------------------
  task automatic wait_line(input int line);
    do @(negedge clk); while (!(disp_line_start === 1'b1 && int'(disp_line_index) == line));
  endtask

  task automatic wait_frames(input int frames);
    repeat (frames) wait_line(0);
  endtask

  // Start the display near the end of a frame and enable the engine, so
  // that the first produced frame follows soon.
  task automatic start(input int first_line = 250);
    u_display.start(first_line);
    u_pose.active = 1'b1;
    wait_line(first_line + 2);
    enable(1'b1);
  endtask

  // Stop in the middle of a produced frame and let it finish
  task automatic stop();
    wait_line(height / 2);
    enable(1'b0);
    wait_line(0);
    wait_line(4);
  endtask

  // Expected image of the committed configuration under one head pose, as
  // a plain-text PPM of both eyes side by side, with the drop ranges.
  task automatic render_expected(input string file_name, input tb_pose_t head);
    slv_tb_cfg     cfg;
    slv_tb_rowpair rp  [2];
    int            fd;
    int low, high;
    cfg = new();
    cfg.decode(sb.committed, MAX_LAYERS);
    fd = $fopen(file_name, "w");
    $fwrite(fd, "P3\n%0d %0d\n1023\n", 2 * cfg.width, cfg.height);
    for (int row = 0; row < cfg.height; row += 2) begin
      for (int e = 0; e < EYES; e++) begin
        if (row % 32 == 0) begin
          sb.model.bin_slice(cfg, head, e, -1, row / 32, low, high);
          $display("render eye %0d slice %0d drops %0d to %0d", e, row / 32, low, high);
        end
        rp[e] = sb.model.row_pair(cfg, head, e, -1, row);
      end
      for (int r = 0; r < 2; r++) begin
        for (int e = 0; e < EYES; e++) begin
          for (int c = 0; c < cfg.width; c++) begin
            $fwrite(fd, "%0d %0d %0d\n", rp[e].pixel[r*cfg.width+c][9:0],
                    rp[e].pixel[r*cfg.width+c][19:10], rp[e].pixel[r*cfg.width+c][29:20]);
          end
        end
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  task automatic read_counter(input slv_counter_e counter, output logic [31:0] value);
    u_apb.read(REG_COUNTER_BASE + 4 * counter, value);
  endtask

  task automatic expect_counter(input slv_counter_e counter, input longint low, input longint high);
    logic [31:0] value;
    read_counter(counter, value);
    $display("FIGURE counter %s = %0d (expected %0d to %0d)", counter.name(), value, low, high);
    if (longint'(value) < low || longint'(value) > high)
      sb.error($sformatf("counter %s is %0d, expected %0d to %0d", counter.name(), value, low, high
               ));
  endtask

  task automatic check_counters(input int late_slices = 0, input int late_slices_most = -1,
                                input int timing_errors = 0);
    expect_counter(COUNT_FRAMES, sb.expect_frames, sb.expect_frames);
    expect_counter(COUNT_LATE_POSES, sb.expect_late_poses,
                   sb.expect_late_poses + sb.idle_boundaries);
    expect_counter(COUNT_LATE_SLICES, late_slices,
                   (late_slices_most < 0) ? late_slices : late_slices_most);
    for (int e = 0; e < EYES; e++) begin
      expect_counter(e ? COUNT_DROPS_RIGHT : COUNT_DROPS_LEFT, sb.expect_drops_low[e],
                     sb.expect_drops_high[e]);
      expect_counter(e ? COUNT_UNDERFLOW_RIGHT : COUNT_UNDERFLOW_LEFT,
                     sb.underflow_cycles[e] + sb.background_slots[e],
                     sb.underflow_cycles[e] + sb.background_slots[e] + sb.background_either[e]);
    end
    expect_counter(COUNT_AXI_ERRORS, sb.expect_axi_errors, sb.expect_axi_errors);
    expect_counter(COUNT_TIMING_ERRORS, timing_errors, timing_errors);
    expect_counter(COUNT_PROTOCOL_ERRORS, sb.expect_protocol_errors, sb.expect_protocol_errors);
  endtask

  // ---------------------------------------------------------------------------
  // Accesses in the first cycle after a reset
  // ---------------------------------------------------------------------------
  localparam logic [31:0] STATUS_TAKE_BUSY = 32'h4;

  // Returns at a falling clock edge where both display sinks will have TREADY
  // high at the next rising edge
  task automatic wait_ready_edge();
    do @(negedge clk); while (!(left_tready === 1'b1 && right_tready === 1'b1));
  endtask

  // Response to the first rising clock edge after a release: no pose taken
  // after a core reset, known stream outputs, and the slot that both sinks
  // asked for served within a few cycles
  localparam int FIRST_SLOT_CYCLES = 8;

  task automatic check_first_edge(input string which);
    bit asked;
    bit left_served;
    bit right_served;
    asked = left_tready === 1'b1 && right_tready === 1'b1;
    @(posedge clk);
    #1;
    if (which == "core" && pose_ready !== 1'b0)
      sb.error("pose_ready high in the first cycle after a core reset");
    left_served  = 1'b0;
    right_served = 1'b0;
    for (int k = 0; k < FIRST_SLOT_CYCLES && !(left_served && right_served); k++) begin
      if ($isunknown({left_tvalid, right_tvalid}))
        sb.error($sformatf("TVALID unknown after the %s reset", which));
      if (left_tvalid === 1'b1 && ($isunknown(left_tdata) || left_tdata[31:30] != 2'b00))
        sb.error($sformatf("left TDATA unknown or bits 31:30 set after the %s reset", which));
      if (right_tvalid === 1'b1 && ($isunknown(right_tdata) || right_tdata[31:30] != 2'b00))
        sb.error($sformatf("right TDATA unknown or bits 31:30 set after the %s reset", which));
      left_served  = left_served || left_tvalid === 1'b1;
      right_served = right_served || right_tvalid === 1'b1;
      @(posedge clk);
      #1;
    end
    if (asked && !(left_served && right_served))
      sb.error($sformatf(
               "the slot asked for in the first cycle after the %s reset was not served", which));
  endtask

  // A pose offered in the first cycle, which waits for the next window
  bit first_pose_waiting = 1'b0;

  task automatic offer_first_pose();
    u_pose.active = 1'b0;
    first_pose_waiting = 1'b1;
    fork
      begin
        u_pose.offer(u_pose.random_pose());
        first_pose_waiting = 1'b0;
        u_pose.active = 1'b1;
      end
    join_none
  endtask

  // An APB write and reads starting at the first pclk edge after a release
  task automatic first_apb_accesses(input bit core_side);
    logic [31:0] pattern;
    pattern = $urandom & 32'h0000_07FF;
    u_apb.write(REG_IRQ_ENABLE, pattern);
    u_apb.expect_read(REG_IRQ_ENABLE, pattern);
    u_apb.expect_read(REG_ID, BLOCK_ID);
    if (core_side) u_apb.expect_read(REG_COUNTER_BASE + 4 * COUNT_FRAMES, 32'h0, 32'h0);
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Core reset released where both streams are asked for a slot, with a
  // pose offer and APB accesses in the first cycle after it. TVALID must be
  // low from the second cycle of the reset.
  task automatic core_reset_then_access(input int cycles);
    u_pose.active = 1'b0;
    while (pose_valid === 1'b1) @(negedge clk);
    @(negedge clk) rst_n = 1'b0;
    sb.core_reset(1'b1);
    @(posedge clk);
    repeat (cycles) begin
      @(posedge clk);
      if (left_tvalid !== 1'b0 || right_tvalid !== 1'b0)
        sb.error("TVALID high during a core reset");
    end
    wait_ready_edge();
    rst_n = 1'b1;
    sb.core_reset(1'b0);
    offer_first_pose();
    fork
      check_first_edge("core");
      first_apb_accesses(1'b1);
    join
  endtask

  // APB reset asserted at once and released on a pclk edge before which
  // both streams are asked for a slot, with the same accesses. A reset that
  // must end in blanking, where the display asks for no slot, leaves the
  // streams out.
  task automatic apb_reset_then_access(input int cycles, input bit with_slot = 1'b1);
    presetn = 1'b0;
    sb.apb_reset();
    repeat (cycles) @(posedge pclk);
    do @(negedge pclk); while (with_slot && !(left_tready === 1'b1 && right_tready === 1'b1));
    presetn = 1'b1;
    if (pose_valid !== 1'b1) offer_first_pose();
    fork
      check_first_edge("APB");
      first_apb_accesses(1'b0);
    join
  endtask

  // ---------------------------------------------------------------------------
  // Take timing
  // ---------------------------------------------------------------------------
  // Polls STATUS from the take point at line H and returns the first and last
  // start of a read that saw TAKE_BUSY, in core cycles after the strobe
  task automatic measure_take(output int first, output int last);
    logic   [31:0] value;
    longint        strobe;
    int            started;
    wait_line(height);
    strobe = sb.cycle;
    first  = -1;
    last   = -1;
    for (int k = 0; k < 24; k++) begin
      started = int'(sb.cycle - strobe);
      u_apb.read(REG_STATUS, value);
      if (value & STATUS_TAKE_BUSY) begin
        if (first < 0) first = started;
        last = started;
      end
    end
    $display("FIGURE take seen busy by STATUS reads started %0d to %0d cycles after line %0d",
             first, last, height);
    if (first < 0) sb.error("no STATUS read saw TAKE_BUSY after the take point");
  endtask

  // Waits until the given number of core cycles after the strobe of line H
  task automatic wait_after_take_point(input int cycles);
    longint strobe;
    wait_line(height);
    strobe = sb.cycle;
    while (sb.cycle < strobe + cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Figures and verdict
  // ---------------------------------------------------------------------------
  task automatic report_bus();
    real bytes_per_pixel, occupancy;
    bytes_per_pixel = (sb.produced_slots == 0) ? 0.0 : 32.0 * u_mem.beats / sb.produced_slots;
    occupancy = (sb.produced_cycles == 0) ? 0.0 : real'(u_mem.beats) / sb.produced_cycles;
    $display(
        "FIGURE bus: %0d reads, %0d beats, %0.2f bytes per pixel, occupancy %0.1f%%, most outstanding %0d",
        u_mem.reads, u_mem.beats, bytes_per_pixel, 100.0 * occupancy, u_mem.most_outstanding);
  endtask

  task automatic report_latency();
    $display(
        "FIGURE pose to first pixel of its slice: %0d slices, %0d to %0d cycles, boundary to first pixel %0d to %0d cycles",
        sb.pose_latency_count, sb.smallest_pose_latency, sb.largest_pose_latency, sb.smallest_lead,
        sb.largest_lead);
  endtask

  task automatic finish();
    if (first_pose_waiting)
      sb.error("the pose offered in the first cycle after a reset was never taken");
    sb.check_pose_stopped();
    sb.report_cover();
    sb.report_pixels();
    $display("FIGURE slot to transfer at most %0d cycles left, %0d right", u_left.longest_lag,
             u_right.longest_lag);
    report_bus();
    report_latency();
    if (sb.errors == 0) begin
      $display("PASS %s", TEST_NAME);
    end else begin
      $display("FAIL %s: %0d errors", TEST_NAME, sb.errors);
      $error("FAIL %s", TEST_NAME);
    end
    $finish;
  endtask

endmodule
