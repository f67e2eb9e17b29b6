// =============================================================================
// tb_model_near_plane.sv : model listing of layers hit before the near plane
// =============================================================================

module tb_model_near_plane;
  import slv_pkg::*;
  import slv_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // A floor quad 0.4 mm below the eye, so that rays more than 0.4096 below
  // the horizon meet it nearer than the near plane, and a cylinder whose
  // wall lies 0.4 mm ahead of the eye, which every ray meets nearer than that.
  // An opaque panel 1 m ahead of the right eye alone shows a certain cull.
  localparam int WIDTH = 256;
  localparam real GAP = 0.0004;
  localparam longint unsigned GRID_BASE = 64'h0001_0000;
  localparam longint unsigned BASE_FLOOR = 64'h0002_0000;
  localparam longint unsigned BASE_WALL = 64'h0004_0000;
  localparam longint unsigned BASE_PANEL = 64'h0006_0000;
  localparam logic [29:0] BACKGROUND = {10'd700, 10'd300, 10'd100};
  localparam int FLOOR = 0;
  localparam int WALL = 1;
  localparam int PANEL = 2;

  slv_tb_memory memory;
  slv_tb_model model;
  slv_tb_cfg cfg;
  tb_pose_t head;
  int errors;

  function automatic tb_layer_t textured_layer(input longint unsigned base);
    tb_layer_t layer;
    layer = '{default: 0};
    layer.enable = 1'b1;
    layer.eye_mask = 2'b11;
    layer.use_alpha = 1'b1;
    layer.format = FMT_RGBA8;
    layer.levels = 1;
    layer.tex_base = base;
    layer.w0 = 64;
    layer.h0 = 64;
    return layer;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void fail(input string message);
    errors++;
    $display("ERROR: %s", message);
  endfunction

  function automatic void expect_listing(input int n, input int i, input int j, input int state);
    int listed;
    listed = model.listing(cfg, head, 0, n, i, j, model.transform(cfg, head, 0, n));
    if (listed != state)
      fail($sformatf("layer %0d cell (%0d, %0d): listing %0d, not %0d", n, i, j, listed, state));
  endfunction

  function automatic void expect_cover(input int eye, input int n, input int i, input int j,
                                       input int state);
    int covered;
    covered = model.covering(cfg, eye, n, i, j, model.transform(cfg, head, eye, n));
    if (covered != state)
      fail($sformatf("layer %0d cell (%0d, %0d): cover %0d, not %0d", n, i, j, covered, state));
  endfunction

  function automatic void expect_kept(input int i, input int j, input bit floor_maybe,
                                      input bit wall_maybe);
    model.bin_cell(cfg, head, 0, i, j);
    if (!model.cell_keep[FLOOR] || model.cell_maybe[FLOOR] != floor_maybe)
      fail($sformatf(
           "cell (%0d, %0d): floor kept %0d maybe %0d, expected 1 %0d",
           i,
           j,
           model.cell_keep[FLOOR],
           model.cell_maybe[FLOOR],
           floor_maybe
           ));
    if (!model.cell_keep[WALL] || model.cell_maybe[WALL] != wall_maybe)
      fail($sformatf(
           "cell (%0d, %0d): wall kept %0d maybe %0d, expected 1 %0d",
           i,
           j,
           model.cell_keep[WALL],
           model.cell_maybe[WALL],
           wall_maybe
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    slv_tb_rowpair rp;
    logic [29:0] nearest;
    int index;

    errors = 0;
    memory = new();
    model  = new(memory, LAYER_LIMIT);
    cfg    = new();
    head   = pose_identity();

    // Undistorted grid of 90 degrees, tangents from -1 to 1
    cfg.width = WIDTH;
    cfg.height = WIDTH;
    cfg.background = BACKGROUND;
    cfg.grid_base = '{GRID_BASE, GRID_BASE};
    cfg.eye_position = '{'{0.0, 0.0, 0.0}, '{0.0, 0.0, 0.0}};
    memory.write_grid(GRID_BASE, WIDTH, WIDTH, 45.0, 0.0, 0.0, 0.0);
    foreach (cfg.layer[n]) cfg.layer[n] = '{default: 0};

    // Floor 8 m square, facing up
    cfg.layer[FLOOR] = textured_layer(BASE_FLOOR);
    cfg.layer[FLOOR].pose = pose_axis_angle(1.0, 0.0, 0.0, -PI / 2.0, 0.0, -GAP, 0.0);
    cfg.layer[FLOOR].size_a = 8.0;
    cfg.layer[FLOOR].size_b = 8.0;
    memory.write_texture(BASE_FLOOR, 64, 64, 1, 1, 0);

    // Cylinder of 1 m radius and 2 radians around the eye
    cfg.layer[WALL] = textured_layer(BASE_WALL);
    cfg.layer[WALL].cylinder = 1'b1;
    cfg.layer[WALL].pose = pose_axis_angle(0.0, 1.0, 0.0, 0.0, 0.0, 0.0, 1.0 - GAP);
    cfg.layer[WALL].size_a = 1.0;
    cfg.layer[WALL].size_b = 2.0;
    cfg.layer[WALL].size_c = 1.0;
    memory.write_texture(BASE_WALL, 64, 64, 1, 2, 0);

    // Opaque panel 4 m square, right eye only
    cfg.layer[PANEL] = textured_layer(BASE_PANEL);
    cfg.layer[PANEL].eye_mask = 2'b10;
    cfg.layer[PANEL].use_alpha = 1'b0;
    cfg.layer[PANEL].pose = pose_axis_angle(0.0, 1.0, 0.0, 0.0, 0.0, 0.0, -1.0);
    cfg.layer[PANEL].size_a = 4.0;
    cfg.layer[PANEL].size_b = 4.0;
    memory.write_texture(BASE_PANEL, 64, 64, 1, 3, 0);

    // Floor by cell row: above the horizon, at it, in front of the near
    // plane, and only nearer than the near plane
    expect_listing(FLOOR, 3, 2, 0);
    expect_listing(FLOOR, 3, 3, 2);
    expect_listing(FLOOR, 3, 4, 1);
    expect_listing(FLOOR, 3, 5, 1);
    expect_listing(FLOOR, 3, 6, 3);
    expect_listing(FLOOR, 0, 7, 3);
    expect_listing(FLOOR, 7, 7, 3);

    // Wall, nearer than the near plane everywhere
    expect_listing(WALL, 0, 0, 3);
    expect_listing(WALL, 3, 3, 3);
    expect_listing(WALL, 7, 6, 3);

    // An opaque floor culls for certain in no cell whose box corners meet
    // it nearer than the near plane
    expect_cover(1, PANEL, 3, 3, 1);
    cfg.layer[FLOOR].use_alpha = 1'b0;
    expect_cover(0, FLOOR, 3, 6, 2);
    cfg.layer[FLOOR].use_alpha = 1'b1;

    // Kept, and accepted without the layer only where its hits are nearer
    expect_kept(3, 5, 1'b0, 1'b1);
    expect_kept(3, 6, 1'b1, 1'b1);

    // Pixel (100, 200) may show the background
    rp = model.row_pair(cfg, head, 0, 0, 200);
    index = 100;
    if (!rp.lane[index*LAYER_LIMIT+FLOOR].listed || !rp.lane[index*LAYER_LIMIT+FLOOR].maybe)
      fail("pixel (100, 200): floor not kept as optional");
    if (!rp.lane[index*LAYER_LIMIT+FLOOR].in_rect) fail("pixel (100, 200): floor not hit inside");
    if (rp.closest(index, BACKGROUND, nearest) != 0)
      fail($sformatf("pixel (100, 200): background not accepted, nearest 0x%08h", nearest));

    // Pixel (100, 170) must show the floor
    rp = model.row_pair(cfg, head, 0, 0, 170);
    if (rp.lane[index*LAYER_LIMIT+FLOOR].maybe) fail("pixel (100, 170): floor kept as optional");

    if (errors == 0) begin
      $display("PASS tb_model_near_plane");
    end else begin
      $display("FAIL tb_model_near_plane: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
