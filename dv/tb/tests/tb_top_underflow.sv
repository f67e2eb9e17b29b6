// =============================================================================
// tb_top_underflow.sv : a memory stall mid-frame, slots stay locked to the display
// =============================================================================

module tb_top_underflow #(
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
      .TEST_NAME      ("underflow"),
      .WATCHDOG_CYCLES(600_000)
  ) u_env ();

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0155_0155);
    for (int k = 0; k < 3; k++) begin
      layer = u_env.quad(
          pose_facing(
              1.5 + 0.2 * k, 10.0 * k - 10.0, 5.0 - 5.0 * k, 10.0, 10.0, 0.0
          ),
          1.2,
          1.2,
          200,
          200,
          130 + k,
          k,
          1'b1,
          1'b0
      );
      u_env.write_layer(k, layer);
    end
    u_env.commit();
    u_env.u_pose.max_angle = 1.0;
    u_env.u_pose.max_shift = 0.01;
    u_env.start();
    u_env.wait_frames(1);

    // No read data for 3,000 cycles in the middle of the frame
    u_env.wait_line(110);
    u_env.u_mem.pause_until = sb.cycle + 3000;
    u_env.stop();
    $display("FIGURE underflow cycles left %0d right %0d", sb.underflow_cycles[0],
             sb.underflow_cycles[1]);
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] == 0)
      sb.error("the stall caused no underflow");
    u_env.check_counters();
    sb.check_accuracy(256 * 256);
    u_env.finish();
  end

endmodule
