// =============================================================================
// tb_top_vtotal_switch.sv : V_TOTAL changed while running, longer and back
// =============================================================================

module tb_top_vtotal_switch #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("vtotal_switch"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  localparam int SHORT_TOTAL = 276;
  localparam int LONG_TOTAL = 300;

  // The display changes its timing at the frame boundary after the take
  // point of the commit, which is where the new V_TOTAL must apply
  task automatic switch_total(input int v_total);
    u_env.wait_line(40);
    u_env.u_apb.write(REG_V_TOTAL, 32'(v_total));
    u_env.commit();
    u_env.wait_line(0);
    u_env.u_display.v_total = v_total;
  endtask

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display(256, 256, 288, SHORT_TOTAL);
    u_env.set_optics();
    u_env.set_background(30'h0100_4010);
    layer = u_env.quad(pose_facing(1.9, -3.0, 6.0, 25.0, -15.0, 0.0), 1.7, 1.3, 170, 130, 60);
    u_env.write_layer(2, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 2.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);

    // Slice 0 of the frame after each switch has its boundary in the last
    // lines of the frame before it, at the old V_TOTAL
    switch_total(LONG_TOTAL);
    switch_total(SHORT_TOTAL);
    u_env.stop();
    u_env.check_counters();
    sb.check_accuracy(3 * 256 * 256);
    u_env.finish();
  end

endmodule
