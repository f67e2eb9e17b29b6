// =============================================================================
// tb_setup.sv : slice setup and transform table against a real-number model
// =============================================================================

module tb_setup;

  import slv_pkg::*;

  parameter int unsigned MAX_LAYERS = 16;

  localparam int unsigned FRAMES = 3;
  localparam int unsigned SLICES_PER_FRAME = 3;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam real TOLERANCE = 1.0e-6;
  localparam real PI = 3.14159265358979323846;

  typedef real matrix_t[3][4];

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_setup: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test: setup and one table per eye
  // ---------------------------------------------------------------------------
  slv_cfg_t                            active;
  logic                                frame_start = 1'b0;
  logic                                frame_done;
  logic                                slice_start = 1'b0;
  logic             [     SLICE_W-1:0] slice_index = '0;
  logic                                slice_bank = 1'b0;
  slv_pose_t                           slice_pose;
  logic                                slice_done;
  logic                                table_write;
  logic                                table_eye;
  logic                                table_both;
  logic                                table_bank;
  logic             [     LAYER_W-1:0] table_layer;
  logic             [TABLE_WORD_W-1:0] table_word;
  fp32_t                               table_data;
  logic             [        EYES-1:0] eye_ready;
  logic             [     SLICE_W-1:0] eye_slice;
  logic                                eye_bank;

  logic             [        EYES-1:0] read_enable = '0;
  logic                                read_bank = 1'b0;
  logic             [     LAYER_W-1:0] read_layer = '0;
  slv_table_entry_t                    read_entry         [EYES];

  slv_setup #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cdc_setup_active       (active),
      .frame_setup_frame_start(frame_start),
      .setup_frame_frame_done (frame_done),
      .frame_setup_slice_start(slice_start),
      .frame_setup_slice_index(slice_index),
      .frame_setup_slice_bank (slice_bank),
      .frame_setup_slice_pose (slice_pose),
      .setup_frame_slice_done (slice_done),
      .setup_table_write      (table_write),
      .setup_table_eye        (table_eye),
      .setup_table_both       (table_both),
      .setup_table_bank       (table_bank),
      .setup_table_layer      (table_layer),
      .setup_table_word       (table_word),
      .setup_table_data       (table_data),
      .setup_eye_ready        (eye_ready),
      .setup_eye_slice        (eye_slice),
      .setup_eye_bank         (eye_bank)
  );

  // Port 0 stands for a lane and returns the transform, port 1 for the binner
  for (genvar eye = 0; eye < EYES; eye++) begin : g_table
    slv_table_entry_t [1:0] entry;

    slv_xform_table #(
        .MAX_LAYERS(MAX_LAYERS),
        .READ_PORTS(2)
    ) u_table (
        .clk              (clk),
        .rst_n            (rst_n),
        .setup_table_write(table_write && (table_both || (table_eye == 1'(eye)))),
        .setup_table_bank (table_bank),
        .setup_table_layer(table_layer),
        .setup_table_word (table_word),
        .setup_table_data (table_data),
        .unit_table_read  ({2{read_enable[eye]}}),
        .unit_table_bank  ({2{read_bank}}),
        .unit_table_layer ({2{read_layer}}),
        .table_unit_entry (entry)
    );

    always_comb begin
      read_entry[eye].xform = entry[0].xform;
      read_entry[eye].bound = entry[1].bound;
      if ((entry[0].bound != '0) || (entry[1].xform != '0)) begin
        read_entry[eye] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FP32 conversion, round to nearest even, subnormals flushed
  // ---------------------------------------------------------------------------
  function automatic real to_real(fp32_t value);
    logic [63:0] bits;
    if (value[30:23] == 8'd0) return 0.0;
    bits = {value[31], 11'(32'(value[30:23]) - 127 + 1023), value[22:0], 29'd0};
    return $bitstoreal(bits);
  endfunction

  function automatic fp32_t to_fp32(real value);
    logic [63:0] bits;
    int          exponent;
    logic [52:0] mantissa;
    logic [24:0] rounded;
    logic        round_bit;
    logic        sticky;
    if (value == 0.0) return '0;
    bits      = $realtobits(value);
    exponent  = int'(bits[62:52]) - 1023 + 127;
    mantissa  = {1'b1, bits[51:0]};
    rounded   = {1'b0, mantissa[52:29]};
    round_bit = mantissa[28];
    sticky    = |mantissa[27:0];
    if (round_bit && (sticky || rounded[0])) rounded = rounded + 1;
    if (rounded[24]) begin
      rounded  = rounded >> 1;
      exponent = exponent + 1;
    end
    if (exponent <= 0) return {bits[63], 31'd0};
    if (exponent >= 255) return {bits[63], 8'hFF, 23'd0};
    return {bits[63], 8'(exponent), rounded[22:0]};
  endfunction

  function automatic real random_real(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  // ---------------------------------------------------------------------------
  // Random poses and layers
  // ---------------------------------------------------------------------------
  function automatic slv_quat_t random_quat(real spread);
    real x, y, z, w, norm;
    slv_quat_t quat;
    x = random_real(-spread, spread);
    y = random_real(-spread, spread);
    z = random_real(-spread, spread);
    w = random_real(-1.0, 1.0);
    if (w >= 0.0) w = w + 0.2;
    else w = w - 0.2;
    norm   = $sqrt(x * x + y * y + z * z + w * w);
    quat.x = to_fp32(x / norm);
    quat.y = to_fp32(y / norm);
    quat.z = to_fp32(z / norm);
    quat.w = to_fp32(w / norm);
    return quat;
  endfunction

  function automatic slv_vec3_t random_vec(real spread);
    slv_vec3_t vec;
    vec.x = to_fp32(random_real(-spread, spread));
    vec.y = to_fp32(random_real(-spread, spread));
    vec.z = to_fp32(random_real(-spread, spread));
    return vec;
  endfunction

  task automatic randomize_config(int unsigned enabled_layers);
    active = '0;
    for (int eye = 0; eye < EYES; eye++) begin
      active.general.eye_position[eye] = random_vec(0.05);
    end
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      slv_layer_cfg_t entry;
      entry                  = '0;
      entry.enable           = (layer < enabled_layers);
      entry.cylinder         = $urandom_range(0, 1);
      entry.head_locked      = ($urandom_range(0, 3) == 0);
      entry.eye_mask         = 2'b11;
      entry.pose.orientation = random_quat(1.0);
      entry.pose.position    = random_vec(2.0);
      entry.tex_width        = TEX_DIM_W'($urandom_range(1, 4096));
      entry.tex_height       = TEX_DIM_W'($urandom_range(1, 4096));
      if (entry.cylinder) begin
        entry.size_a = to_fp32(random_real(0.5, 4.0));
        entry.size_b = to_fp32(random_real(0.1, 2.0 * PI - 0.01));
        entry.size_c = to_fp32(random_real(0.5, 4.0));
      end else begin
        entry.size_a = to_fp32(random_real(0.2, 3.0));
        entry.size_b = to_fp32(random_real(0.2, 3.0));
        entry.size_c = to_fp32(random_real(-5.0, 5.0));
      end
      active.layer[layer] = entry;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model: M = S A^-1 H E and the eye-from-layer record (A^-1 H E)^-1, with E
  // the translation by the eye position
  // ---------------------------------------------------------------------------
  function automatic matrix_t pose_matrix(slv_pose_t pose);
    matrix_t m;
    real x, y, z, w;
    x = to_real(pose.orientation.x);
    y = to_real(pose.orientation.y);
    z = to_real(pose.orientation.z);
    w = to_real(pose.orientation.w);
    m[0][0] = 1.0 - 2.0 * (y * y + z * z);
    m[0][1] = 2.0 * (x * y - z * w);
    m[0][2] = 2.0 * (x * z + y * w);
    m[1][0] = 2.0 * (x * y + z * w);
    m[1][1] = 1.0 - 2.0 * (x * x + z * z);
    m[1][2] = 2.0 * (y * z - x * w);
    m[2][0] = 2.0 * (x * z - y * w);
    m[2][1] = 2.0 * (y * z + x * w);
    m[2][2] = 1.0 - 2.0 * (x * x + y * y);
    m[0][3] = to_real(pose.position.x);
    m[1][3] = to_real(pose.position.y);
    m[2][3] = to_real(pose.position.z);
    return m;
  endfunction

  function automatic matrix_t translation(slv_vec3_t position);
    matrix_t m;
    for (int r = 0; r < 3; r++) for (int c = 0; c < 3; c++) m[r][c] = (r == c) ? 1.0 : 0.0;
    m[0][3] = to_real(position.x);
    m[1][3] = to_real(position.y);
    m[2][3] = to_real(position.z);
    return m;
  endfunction

  function automatic matrix_t multiply(matrix_t left, matrix_t right);
    matrix_t m;
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 4; c++) begin
        m[r][c] = (c == 3) ? left[r][3] : 0.0;
        for (int k = 0; k < 3; k++) m[r][c] += left[r][k] * right[k][c];
      end
    end
    return m;
  endfunction

  // Inverse of a rotation and translation
  function automatic matrix_t rigid_inverse(matrix_t m);
    matrix_t inverse;
    for (int r = 0; r < 3; r++) begin
      inverse[r][3] = 0.0;
      for (int c = 0; c < 3; c++) begin
        inverse[r][c] = m[c][r];
        inverse[r][3] -= m[c][r] * m[c][3];
      end
    end
    return inverse;
  endfunction

  function automatic matrix_t texture_scale(slv_layer_cfg_t layer);
    matrix_t s;
    real width, height;
    for (int r = 0; r < 3; r++) for (int c = 0; c < 4; c++) s[r][c] = 0.0;
    width  = real'(layer.tex_width);
    height = real'(layer.tex_height);
    if (layer.cylinder) begin
      s[0][0] = 1.0 / to_real(layer.size_a);
      s[1][1] = -height * to_real(layer.size_c) / (to_real(layer.size_a) * to_real(layer.size_b));
      s[1][3] = height / 2.0;
      s[2][2] = 1.0 / to_real(layer.size_a);
    end else begin
      s[0][0] = width / to_real(layer.size_a);
      s[0][3] = width / 2.0;
      s[1][1] = -height / to_real(layer.size_b);
      s[1][3] = height / 2.0;
      s[2][2] = 1.0;
    end
    return s;
  endfunction

  function automatic void model_entry(int layer, int eye, slv_pose_t head, output matrix_t xform,
                                      output matrix_t bound);
    matrix_t eye_from_layer_unscaled;
    matrix_t layer_from_eye;
    matrix_t view;
    view = translation(active.general.eye_position[eye]);
    if (!active.layer[layer].head_locked) view = multiply(pose_matrix(head), view);
    layer_from_eye = multiply(rigid_inverse(pose_matrix(active.layer[layer].pose)), view);
    xform = multiply(texture_scale(active.layer[layer]), layer_from_eye);
    bound = rigid_inverse(layer_from_eye);
  endfunction

  // ---------------------------------------------------------------------------
  // Table write monitor
  // ---------------------------------------------------------------------------
  int unsigned writes     [EYES] [LAYER_LIMIT][TABLE_WORDS];
  int unsigned eye_writes [EYES];
  bit          eye_seen   [EYES];
  int unsigned ready_cycle[EYES];

  task automatic clear_monitor();
    for (int eye = 0; eye < EYES; eye++) begin
      eye_writes[eye] = 0;
      eye_seen[eye]   = 1'b0;
      for (int layer = 0; layer < LAYER_LIMIT; layer++)
      for (int word = 0; word < TABLE_WORDS; word++) writes[eye][layer][word] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (table_write) begin
      for (int eye = 0; eye < EYES; eye++) begin
        if (table_both || (table_eye == 1'(eye))) begin
          writes[eye][table_layer][table_word]++;
          eye_writes[eye]++;
          if (eye_seen[eye]) begin
            errors++;
            $display("ERROR %0d: eye %0d written after its ready", cycle, eye);
          end
        end
      end
      if (table_bank !== slice_bank) begin
        errors++;
        $display("ERROR %0d: write to bank %0d during setup of bank %0d", cycle, table_bank,
                 slice_bank);
      end
    end
    for (int eye = 0; eye < EYES; eye++) begin
      if (eye_ready[eye]) begin
        eye_seen[eye]    = 1'b1;
        ready_cycle[eye] = cycle;
        if (eye_writes[eye] != TABLE_WORDS * MAX_LAYERS) begin
          errors++;
          $display("ERROR %0d: eye %0d ready after %0d writes", cycle, eye, eye_writes[eye]);
        end
        if ((eye_slice !== slice_index) || (eye_bank !== slice_bank)) begin
          errors++;
          $display("ERROR %0d: eye %0d ready names slice %0d bank %0d", cycle, eye, eye_slice,
                   eye_bank);
        end
        if ((eye == 1) && !eye_seen[0]) begin
          errors++;
          $display("ERROR %0d: right eye ready before the left", cycle);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  real worst_error = 0.0;
  int unsigned frame_cycles = 0;
  int unsigned slice_cycles = 0;
  int unsigned left_cycles = 0;
  int unsigned right_cycles = 0;

  task automatic run_frame();
    int unsigned start;
    @(negedge clk);
    frame_start = 1'b1;
    start = cycle;
    @(negedge clk);
    frame_start = 1'b0;
    while (!frame_done) @(negedge clk);
    frame_cycles = cycle - start;
  endtask

  task automatic run_slice(int unsigned index, slv_pose_t pose);
    int unsigned start;
    clear_monitor();
    @(negedge clk);
    slice_start = 1'b1;
    slice_index = SLICE_W'(index);
    slice_bank = index[0];
    slice_pose = pose;
    start = cycle;
    @(negedge clk);
    slice_start = 1'b0;
    slice_pose  = '0;
    while (!slice_done) @(negedge clk);
    slice_cycles = cycle - start;
    @(negedge clk);
    left_cycles  = ready_cycle[0] - start;
    right_cycles = ready_cycle[1] - start;
    for (int eye = 0; eye < EYES; eye++) begin
      if (!eye_seen[eye]) begin
        errors++;
        $display("ERROR: eye %0d never ready for slice %0d", eye, index);
      end
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        for (int word = 0; word < TABLE_WORDS; word++) begin
          if (writes[eye][layer][word] != 1) begin
            errors++;
            $display("ERROR: eye %0d layer %0d word %0d written %0d times", eye, layer, word,
                     writes[eye][layer][word]);
          end
        end
      end
    end
    check_tables(index[0], pose);
  endtask

  function automatic void compare(string what, int layer, int eye, matrix_t expected,
                                  slv_mat34_t got);
    for (int r = 0; r < 3; r++) begin
      real largest, error;
      largest = 0.0;
      for (int c = 0; c < 4; c++) begin
        if (expected[r][c] > largest) largest = expected[r][c];
        if (-expected[r][c] > largest) largest = -expected[r][c];
      end
      for (int c = 0; c < 4; c++) begin
        error = to_real(got[r][c]) - expected[r][c];
        if (error < 0.0) error = -error;
        error = error / largest;
        if (error > worst_error) worst_error = error;
        if (error > TOLERANCE) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR: %s layer %0d eye %0d [%0d][%0d] = %g, expected %g (%s, %s)", what,
                     layer, eye, r, c, to_real(got[r][c]), expected[r][c],
                     active.layer[layer].cylinder ? "cylinder" : "quad",
                     active.layer[layer].head_locked ? "head" : "world");
          end
        end
      end
    end
  endfunction

  task automatic check_tables(logic bank, slv_pose_t head);
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      @(negedge clk);
      read_enable = '1;
      read_bank   = bank;
      read_layer  = LAYER_W'(layer);
      @(negedge clk);
      read_enable = '0;
      for (int eye = 0; eye < EYES; eye++) begin
        matrix_t xform, bound;
        model_entry(layer, eye, head, xform, bound);
        compare("xform", layer, eye, xform, read_entry[eye].xform);
        compare("bound", layer, eye, bound, read_entry[eye].bound);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    slv_pose_t   pose;
    int unsigned latency_one;
    int unsigned latency_all;
    int unsigned frame_worst;
    int unsigned slice;

    slice = 0;
    randomize_config(MAX_LAYERS);
    slice_pose = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Random frames and slices, both banks
    frame_worst = 0;
    for (int frame = 0; frame < FRAMES; frame++) begin
      randomize_config(MAX_LAYERS);
      run_frame();
      if (frame_cycles > frame_worst) frame_worst = frame_cycles;
      for (int index = 0; index < SLICES_PER_FRAME; index++) begin
        pose.orientation = random_quat(1.0);
        pose.position    = random_vec(1.0);
        run_slice(slice, pose);
        slice++;
      end
    end
    latency_all = slice_cycles;

    // Latency with a single enabled layer
    randomize_config(1);
    run_frame();
    pose.orientation = random_quat(1.0);
    pose.position    = random_vec(1.0);
    run_slice(slice, pose);
    latency_one = slice_cycles;
    if (latency_one != latency_all) begin
      errors++;
      $display("ERROR: slice latency %0d with one layer, %0d with all", latency_one, latency_all);
    end

    $display(
        "tb_setup: MAX_LAYERS %0d, per-frame program %0d cycles, slice %0d cycles, eyes ready after %0d and %0d",
        MAX_LAYERS, frame_worst, latency_all, left_cycles, right_cycles);
    $display("tb_setup: worst error %.3g of the row's largest element", worst_error);
    if (errors == 0) $display("PASS tb_setup");
    else $display("FAIL tb_setup: %0d errors", errors);
    $finish;
  end

endmodule
