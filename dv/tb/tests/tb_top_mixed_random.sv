// =============================================================================
// tb_top_mixed_random.sv : random quads and cylinders of every kind together
// =============================================================================

module tb_top_mixed_random #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  localparam real TWO_PI = 2.0 * PI;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("mixed_random"),
      .WATCHDOG_CYCLES(900_000)
  ) u_env ();

  // ---------------------------------------------------------------------------
  // Lane samples of one watched row, per eye and column
  // ---------------------------------------------------------------------------
  int watch_row = -1;
  int watch_samples  [EYES][MAX_WIDTH];

  initial void'($value$plusargs("watch_row=%d", watch_row));

  for (genvar e = 0; e < EYES; e++) begin : g_watch_eye
    for (genvar l = 0; l < LANES_PER_EYE; l++) begin : g_watch_lane
      always @(posedge u_env.clk) begin
        if (u_env.rst_n && u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid === 1'b1
            && int'(u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag.row) == watch_row)
          watch_samples[e][u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag.col]++;
      end
    end
  end

  function automatic void report_watch();
    string columns;
    if (watch_row < 0) return;
    for (int e = 0; e < EYES; e++) begin
      columns = "";
      for (int c = 0; c < u_env.width; c++)
      columns = {columns, $sformatf(" %0d", watch_samples[e][c])};
      $display("WATCH eye %0d row %0d lane samples per column:%s", e, watch_row, columns);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Layer kinds
  // ---------------------------------------------------------------------------
  // Pixels per radian near the centre of the view, from the default optics
  localparam real PIXELS_PER_RADIAN = 130.0;

  int  format_turn = 0;
  real bias;
  real density;

  // Bias from -2 to +2 and the level-0 texels per pixel. A negative bias
  // keeps a layer at or below one texel per pixel at level 0, because
  // denser layers with a negative bias pass the cache's reuse limit and
  // underflow by design.
  function automatic void draw_density();
    bias = real'(int'($urandom % 65) - 32) / 16.0;
    density = (bias < 0.0) ? u_env.uniform(0.35, 0.9) : u_env.uniform(0.35, 1.8);
  endfunction

  // Texels across an extent of the view
  function automatic int texels(input real radians);
    int count;
    count = int'(radians * PIXELS_PER_RADIAN * density);
    return (count < 8) ? 8 : (count > 4096) ? 4096 : count;
  endfunction

  // Alpha mode, a quarter head-locked and an eighth seen by one eye
  function automatic tb_layer_t dress(input tb_layer_t layer, input bit use_alpha);
    layer.use_alpha = use_alpha;
    layer.straight_alpha = 1'($urandom);
    layer.lod_bias = bias;
    layer.head_locked = ($urandom % 4 == 0);
    if ($urandom % 8 == 0) layer.eye_mask = ($urandom % 2) ? 2'b01 : 2'b10;
    return layer;
  endfunction

  // Formats go round so that every one is present
  function automatic int next_format();
    format_turn++;
    return format_turn % 3;
  endfunction

  // Panel around the centre of one quadrant of the view, nearer with its
  // place in the stack
  function automatic tb_layer_t panel(input int quadrant, input int depth, input int seed,
                                      input bit use_alpha);
    tb_layer_t layer;
    real distance, quad_width, quad_height;
    draw_density();
    distance = 2.4 - 0.2 * depth + u_env.uniform(-0.05, 0.05);
    quad_width = u_env.uniform(0.9, 1.3);
    quad_height = u_env.uniform(0.7, 1.1);
    layer = u_env.quad(
        pose_facing(
            distance,
            ((quadrant % 2) ? 28.0 : -28.0) + u_env.uniform(
                -4.0, 4.0
            ),
            ((quadrant / 2) ? 24.0 : -24.0) + u_env.uniform(
                -3.0, 3.0
            ),
            u_env.uniform(
                -35.0, 35.0
            ),
            u_env.uniform(
                -35.0, 35.0
            ),
            u_env.uniform(
                -30.0, 30.0)
        ),
        quad_width,
        quad_height,
        texels(
            quad_width / distance
        ),
        texels(
            quad_height / distance
        ),
        seed,
        next_format(),
        use_alpha,
        1'b0
    );
    return dress(layer, use_alpha);
  endfunction

  // Wall around the viewer, its axis off the eye by up to half a radius
  function automatic tb_layer_t wall(input int seed, input bit use_alpha);
    tb_layer_t layer;
    tb_pose_t  pose;
    real radius, angle, offset, bearing, height, tilt;
    draw_density();
    radius = u_env.uniform(2.8, 4.5);
    angle = ($urandom % 2) ? TWO_PI - u_env.uniform(0.002, 0.05) : u_env.uniform(2.0, 5.5);
    offset = u_env.uniform(0.0, 0.5) * radius;
    bearing = u_env.uniform(0.0, TWO_PI);
    height = u_env.uniform(2.5, 5.0);
    tilt = u_env.uniform(-8.0, 8.0) * PI / 180.0;
    pose = quat_mul(
        pose_axis_angle(
            0.0,
            1.0,
            0.0,
            u_env.uniform(
                PI - 1.0, PI + 1.0
            ),
            offset * $sin(
                bearing
            ),
            u_env.uniform(
                -0.3, 0.3
            ),
            offset * $cos(
                bearing)
        ),
        pose_axis_angle(
            1.0, 0.0, u_env.uniform(-1.0, 1.0), tilt, 0.0, 0.0, 0.0)
    );
    layer = u_env.cylinder(
        pose,
        radius,
        angle,
        radius * angle / height,
        texels(
            angle
        ),
        texels(
            height / radius
        ),
        seed,
        next_format(),
        use_alpha,
        1'b0
    );
    layer = dress(layer, use_alpha);
    layer.head_locked = 1'b0;
    return layer;
  endfunction

  // Drum in front of the viewer, its opening turned at random
  function automatic tb_layer_t drum(input int seed, input int quadrant);
    tb_layer_t layer;
    tb_pose_t  pose;
    real radius, distance, yaw, pitch, angle, height;
    draw_density();
    radius = u_env.uniform(0.25, 0.45);
    distance = radius + u_env.uniform(1.2, 2.0);
    yaw = (((quadrant % 2) ? 22.0 : -22.0) + u_env.uniform(-6.0, 6.0)) * PI / 180.0;
    pitch = (((quadrant / 2) ? 18.0 : -18.0) + u_env.uniform(-5.0, 5.0)) * PI / 180.0;
    angle = u_env.uniform(1.5, TWO_PI - 0.003);
    height = u_env.uniform(0.5, 0.9);
    pose = quat_mul(
        pose_axis_angle(
            0.0,
            1.0,
            0.0,
            u_env.uniform(
                0.0, TWO_PI
            ),
            distance * $sin(
                yaw
            ),
            distance * $sin(
                pitch
            ),
            -distance * $cos(
                yaw)
        ),
        pose_axis_angle(
            1.0, 0.0, 0.0, u_env.uniform(-20.0, 20.0) * PI / 180.0, 0.0, 0.0, 0.0)
    );
    layer = u_env.cylinder(
        pose,
        radius,
        angle,
        radius * angle / height,
        texels(
            angle * radius / (distance - radius)
        ),
        texels(
            height / (distance - radius)
        ),
        seed,
        next_format(),
        1'b1,
        1'b0
    );
    return dress(layer, 1'b1);
  endfunction

  // Opaque quad near the viewer, large enough to hide whole cells
  function automatic tb_layer_t front(input int seed, input real yaw, input real pitch,
                                      input real spread);
    tb_layer_t layer;
    real quad_width, quad_height;
    draw_density();
    quad_width = u_env.uniform(0.5, 0.8);
    quad_height = u_env.uniform(0.4, 0.7);
    layer = u_env.quad(
        pose_facing(
            1.3,
            yaw + spread * u_env.uniform(
                -1.0, 1.0
            ),
            pitch + 0.75 * spread * u_env.uniform(
                -1.0, 1.0
            ),
            u_env.uniform(
                -20.0, 20.0
            ),
            u_env.uniform(
                -20.0, 20.0
            ),
            u_env.uniform(
                -20.0, 20.0)
        ),
        quad_width,
        quad_height,
        texels(
            quad_width / 1.3
        ),
        texels(
            quad_height / 1.3
        ),
        seed,
        next_format(),
        1'b0,
        1'b0
    );
    return dress(layer, 1'b0);
  endfunction

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // At sixteen layers: a wall, a drum, thirteen panels over the four
  // quadrants and an opaque quad in front. The wall lists in almost every
  // cell, so a quadrant of three panels stacks four layers, and the fourth
  // panel of the first quadrant or the drum adds a fifth. A quarter of the
  // panels are opaque. Four layers keep one of each kind, with a
  // translucent panel, all four over the first quadrant.
  function automatic tb_layer_t scene_layer(input int n, input int drum_quadrant);
    if (n == 0) return wall(200, 1'($urandom));
    if (n == 1) return drum(201, drum_quadrant);
    if (n == MAX_LAYERS - 1)
      return (MAX_LAYERS == 4) ? front(200 + n, -20.0, -18.0, 4.0) : front(200 + n, 0.0, 0.0, 20.0);
    return panel((n - 2) % 4, (n - 2) / 4, 200 + n, ($urandom % 4) != 0 || MAX_LAYERS == 4);
  endfunction

  // Listing, cover and keep of every layer in one cell under its slice's
  // pose, for the triage of a failing seed
  function automatic void explain_cell(input int eye, input int frame, input int i, input int j);
    slv_tb_cfg cfg;
    tb_mat_t   m;
    tb_pose_t  head;
    longint    key;
    tb_hit_t   hit;
    real x[4], y[4], box_x[2], box_y[2];
    key = longint'(frame) * 64 + j;
    if (!sb.frame_cfg.exists(frame) || !sb.slice_pose.exists(key)) begin
      $display("EXPLAIN eye %0d frame %0d cell (%0d, %0d): frame or slice not seen", eye, frame, i,
               j);
      return;
    end
    cfg  = sb.frame_cfg[frame];
    head = sb.slice_pose[key];
    sb.model.bin_cell(cfg, head, eye, i, j);
    for (int n = MAX_LAYERS - 1; n >= 0; n--) begin
      if (!sb.model.visible(cfg, eye, n)) continue;
      m = sb.model.transform(cfg, head, eye, n);
      $display(
          "EXPLAIN eye %0d frame %0d cell (%0d, %0d) layer %0d: listing %0d, cover %0d, kept %0d",
          eye, frame, i, j, n, sb.model.listing(cfg, head, eye, n, i, j, m), sb.model.covering(
          cfg, eye, n, i, j, m), sb.model.cell_keep[n]);
      if (cfg.layer[n].cylinder || cfg.layer[n].use_alpha) continue;
      for (int k = 0; k < 4; k++) begin
        sb.model.grid_point(cfg, eye, i + k % 2, j + k / 2, x[k], y[k]);
        hit = sb.model.ray_hit(cfg.layer[n], m, x[k], y[k]);
        $display("EXPLAIN   corner %0d at (%0.5f, %0.5f): u %0.3f of %0d, v %0.3f of %0d", k, x[k],
                 y[k], hit.u, cfg.layer[n].w0, hit.v, cfg.layer[n].h0);
      end
      box_x[0] = fmin(fmin(x[0], x[1]), fmin(x[2], x[3])) - MARGIN;
      box_x[1] = fmax(fmax(x[0], x[1]), fmax(x[2], x[3])) + MARGIN;
      box_y[0] = fmin(fmin(y[0], y[1]), fmin(y[2], y[3])) - MARGIN;
      box_y[1] = fmax(fmax(y[0], y[1]), fmax(y[2], y[3])) + MARGIN;
      for (int k = 0; k < 4; k++) begin
        hit = sb.model.ray_hit(cfg.layer[n], m, box_x[k%2], box_y[k/2]);
        $display("EXPLAIN   grown box corner %0d: u %0.3f, v %0.3f", k, hit.u, hit.v);
      end
    end
  endfunction

  // One pixel's expected value under the pose of every slice of its frame,
  // and those of the pixels above and below it, to tell a pixel made from
  // another slice's pose or row
  function automatic void probe_pixel(input int eye, input int frame, input int row, input int col);
    slv_tb_rowpair rp;
    longint        key;
    if (!sb.frame_cfg.exists(frame)) return;
    for (int slice = 0; slice < u_env.height / 32; slice++) begin
      key = longint'(frame) * 64 + slice;
      if (!sb.slice_pose.exists(key)) continue;
      rp = sb.model.row_pair(sb.frame_cfg[frame], sb.slice_pose[key], eye, -1, row & ~1);
      $display("PROBE eye %0d frame %0d pixel (%0d, %0d) under the pose of slice %0d: 0x%08h", eye,
               frame, col, row, slice, rp.pixel[(row%2)*rp.width+col]);
    end
    key = longint'(frame) * 64 + row / 32;
    for (int r = row - 4; r <= row + 4; r++) begin
      if (r < 0 || r >= u_env.height || !sb.slice_pose.exists(longint'(frame) * 64 + r / 32))
        continue;
      rp = sb.model.row_pair(sb.frame_cfg[frame], sb.slice_pose[longint'(frame)*64+r/32], eye, -1,
                             r & ~1);
      $display("PROBE eye %0d frame %0d pixel (%0d, %0d) of its own slice: 0x%08h", eye, frame,
               col, r, rp.pixel[(r%2)*rp.width+col]);
    end
  endfunction

  // Rows of each produced frame and eye whose slots got the background
  function automatic void report_fills();
    longint key;
    string  rows;
    int     listed;
    if (!sb.first_filled.first(key)) return;
    do begin
      rows   = "";
      listed = 0;
      for (int r = 0; r < u_env.height && listed < 64; r++) begin
        if (sb.filled_in_row(int'(key % 2), int'(key / 2), r) == 0) continue;
        rows = {rows, $sformatf(" %0d:%0d", r, sb.filled_in_row(int'(key % 2), int'(key / 2), r))};
        listed++;
      end
      $display("FIGURE eye %0d frame %0d: first background slot (%0d, %0d), rows with fills%s",
               key % 2, key / 2, sb.first_filled[key] % 4096, sb.first_filled[key] / 4096, rows);
    end while (sb.first_filled.next(
        key
    ));
  endfunction

  initial begin
    tb_layer_t layer;
    int        drum_quadrant;
    int        frames;
    int        latency_min;
    int        latency_max;
    longint    fills;
    int        explain       [4];
    string     explain_text;
    u_env.reset_all();
    void'($value$plusargs("error_limit=%d", sb.error_limit));
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'($urandom));

    drum_quadrant = (MAX_LAYERS == 4) ? 0 : int'($urandom % 4);
    for (int n = 0; n < MAX_LAYERS; n++) begin
      layer = scene_layer(n, drum_quadrant);
      u_env.write_layer(n, layer);
      $display(
          "SCENE layer %0d: %s%s, size %0.3f x %0.3f, %0d x %0d texels, format %0d, alpha %0d, straight %0d, bias %0.4f, at (%0.3f, %0.3f, %0.3f)",
          n, layer.cylinder ? "cylinder" : "quad", layer.head_locked ? ", head-locked" : "",
          layer.size_a, layer.size_b, layer.w0, layer.h0, layer.format, layer.use_alpha,
          layer.straight_alpha, layer.lod_bias, layer.pose.p[0], layer.pose.p[1], layer.pose.p[2]);
    end
    $display("SCENE background 0x%08h", sb.pending[REG_BACKGROUND/4]);
    u_env.commit();

    // Memory latency and read backpressure
    latency_min = 100;
    latency_max = 425;
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    u_env.u_mem.latency_min = latency_min;
    u_env.u_mem.latency_max = latency_max;
    u_env.u_mem.ar_stall_percent = 20;
    u_env.u_mem.r_gap_percent = 10;
    void'($value$plusargs("ar_stall=%d", u_env.u_mem.ar_stall_percent));
    void'($value$plusargs("r_gap=%d", u_env.u_mem.r_gap_percent));

    frames = 1;
    void'($value$plusargs("frames=%d", frames));
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
    u_env.start();
    u_env.wait_frames(frames);
    u_env.stop();

    if ($value$plusargs(
            "explain=%s", explain_text
        ) && $sscanf(
            explain_text, "%d,%d,%d,%d", explain[0], explain[1], explain[2], explain[3]
        ) == 4)
      explain_cell(explain[0], explain[1], explain[2], explain[3]);
    report_fills();
    report_watch();
    if ($value$plusargs(
            "probe=%s", explain_text
        ) && $sscanf(
            explain_text, "%d,%d,%d,%d", explain[0], explain[1], explain[2], explain[3]
        ) == 4)
      probe_pixel(explain[0], explain[1], explain[2], explain[3]);
    $display("FIGURE drops expected left %0d to %0d, right %0d to %0d", sb.expect_drops_low[0],
             sb.expect_drops_high[0], sb.expect_drops_low[1], sb.expect_drops_high[1]);
    if (MAX_LAYERS > 4 && sb.expect_drops_high[0] + sb.expect_drops_high[1] == 0)
      sb.error("no cell of the scene listed a fifth layer");
    $display("FIGURE read backpressure: AR ready withheld %0d%% of cycles, R idle %0d%% of cycles",
             u_env.u_mem.ar_stall_percent, u_env.u_mem.r_gap_percent);
    // A lane sample for a row that the display has passed cannot be placed
    // in its frame. At half rate such late work is allowed, and its pixels
    // are discarded by the stream.
    if (sb.samples_unplaced != 0 && LANES_PER_EYE == 4)
      sb.error($sformatf("%0d lane samples could not be placed in a frame", sb.samples_unplaced));
    if (sb.samples_checked == 0) sb.error("no lane sample was checked");
    u_env.check_counters();

    // With fewer than four lanes a cell of more layers than lanes runs at
    // half rate, so the stream underflows by design and only its slots
    // that were not filled are compared
    fills = 0;
    for (int e = 0; e < EYES; e++)
    fills += sb.underflow_cycles[e] + sb.background_slots[e] + sb.background_either[e];
    if (LANES_PER_EYE < 4) begin
      $display("FIGURE %0d slots filled with the background at %0d lanes, not checked", fills,
               LANES_PER_EYE);
    end else begin
      if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0)
        sb.error($sformatf(
                 "%0d underflow cycles, target 0", sb.underflow_cycles[0] + sb.underflow_cycles[1]
                 ));
      fills = 0;
    end
    sb.check_accuracy(longint'(frames) * 2 * u_env.width * u_env.height - fills);
    u_env.finish();
  end

endmodule
