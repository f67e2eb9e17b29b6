// =============================================================================
// tb_full_frame_scene.sv : wall and panel scene of the full-size frame
// =============================================================================

// Instantiated beside the test's u_env, which its tasks reach by an upward
// reference.
module tb_full_frame_scene #(
    parameter int MAX_LAYERS = 16
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  // Display timing of the design point
  localparam int H_TOTAL = 2000;

  // Two lines less 343 cycles puts the boundary 4,500 cycles ahead of the
  // slice's first slot, the lead that the pose-to-pixel budget assumes.
  localparam int LEAD_LINES = 2;
  localparam int LEAD_CYCLES = 343;

  // Pose window at its reset value
  localparam int POSE_WINDOW = 400;

  // Level-0 texels per metre at one metre that give about 0.9 texel per
  // pixel at the lens centre (tangent step 2 tan(50 deg) / 1920 per pixel)
  localparam real TEXELS_PER_METRE = 725.0;

  // ---------------------------------------------------------------------------
  // Display and optics
  // ---------------------------------------------------------------------------
  task automatic set_display(input int width, input int height, input int v_total);
    u_env.set_display(width, height, H_TOTAL, v_total, LEAD_LINES, LEAD_CYCLES, POSE_WINDOW);
    u_env.set_optics();
  endtask

  // ---------------------------------------------------------------------------
  // Layers
  // ---------------------------------------------------------------------------
  // An opaque wall behind everything covers both eyes, and a translucent
  // panel covers about half the width of each, so the scene costs about
  // three full-width layer-eyes at the densest rows.
  task automatic write_layers();
    tb_layer_t wall;
    tb_layer_t panel;
    int        wall_texels;
    int        panel_width;
    int        panel_height;

    u_env.set_background(30'h0c0_3010);

    // Wall, 3.8 m square at 1 m
    wall_texels = int'(3.8 * TEXELS_PER_METRE) & ~7;
    wall = u_env.quad(pose_facing(1.0, 0.0, 0.0, 0.0, 0.0, 0.0), 3.8, 3.8, wall_texels, wall_texels,
                      71, FMT_RGBA8);
    u_env.write_layer(0, wall);

    // Panel, 1.7 m x 1.2 m at 1.25 m, tilted and rolled
    panel_width = int'(1.7 * TEXELS_PER_METRE / 1.25) & ~7;
    panel_height = int'(1.2 * TEXELS_PER_METRE / 1.25) & ~3;
    panel = u_env.quad(
        pose_facing(
            1.25, 0.0, 0.0, 8.0, -12.0, 10.0
        ),
        1.7,
        1.2,
        panel_width,
        panel_height,
        72,
        FMT_RGB10A2,
        1'b1,
        1'b0
    );
    u_env.write_layer(MAX_LAYERS - 1, panel);
    u_env.commit();

    $display("FIGURE scene: wall %0d x %0d texels, panel %0d x %0d texels", wall_texels,
             wall_texels, panel_width, panel_height);
  endtask

  // ---------------------------------------------------------------------------
  // Memory latency and head motion
  // ---------------------------------------------------------------------------
  task automatic set_traffic();
    u_env.u_mem.latency_min = 100;
    u_env.u_mem.latency_max = 425;
    u_env.u_pose.max_angle  = 1.0;
    u_env.u_pose.max_shift  = 0.01;
  endtask

endmodule
