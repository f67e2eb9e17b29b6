// =============================================================================
// tb_top_uc2_pose_latency.sv : pose handshake to first pixel with 1 and 16 layers
// =============================================================================

module tb_top_uc2_pose_latency #(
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
      .TEST_NAME      ("uc2_pose_latency"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  localparam int BOUND = 5000;

  int largest  [2];
  int lead_low [2];
  int lead_high[2];

  initial begin
    tb_layer_t layer;
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'h0100_4010);
    layer = u_env.quad(pose_facing(1.8, 0.0, 0.0, 0.0, 20.0, 0.0), 1.8, 1.8, 128, 128, 40);
    u_env.write_layer(0, layer);
    u_env.commit();
    u_env.u_pose.max_angle = 3.0;
    u_env.u_pose.max_shift = 0.02;
    u_env.start();

    // One layer, then every layer from the next take point on
    u_env.wait_frames(1);
    u_env.wait_line(u_env.height / 2);
    for (int n = 1; n < MAX_LAYERS; n++) begin
      layer = u_env.quad(
          pose_facing(
              1.8 + 0.05 * n, -30.0 + 4.0 * n, -20.0 + 3.0 * n, 5.0 * n, -10.0, 0.0
          ),
          0.9,
          0.8,
          64 + 8 * n,
          64,
          40 + n,
          n % 3,
          1'b1,
          1'b0
      );
      u_env.write_layer(n, layer);
    end
    u_env.commit();
    u_env.wait_line(0);
    largest[0]   = sb.largest_pose_latency;
    lead_low[0]  = sb.smallest_lead;
    lead_high[0] = sb.largest_lead;
    u_env.report_latency();
    sb.clear_latency();
    u_env.wait_frames(1);
    u_env.stop();
    largest[1]   = sb.largest_pose_latency;
    lead_low[1]  = sb.smallest_lead;
    lead_high[1] = sb.largest_lead;
    $display("FIGURE one layer: pose to pixel at most %0d cycles, boundary to pixel %0d to %0d",
             largest[0], lead_low[0], lead_high[0]);
    $display("FIGURE %0d layers: pose to pixel at most %0d cycles, boundary to pixel %0d to %0d",
             MAX_LAYERS, largest[1], lead_low[1], lead_high[1]);
    for (int k = 0; k < 2; k++) begin
      if (largest[k] == 0) sb.error("no slice delivered its first pixel in time");
      if (largest[k] > BOUND)
        sb.error($sformatf("pose to pixel %0d cycles, bound %0d", largest[k], BOUND));
    end
    if (lead_high[0] - lead_low[1] > 2 || lead_high[1] - lead_low[0] > 2)
      sb.error("the time from boundary to pixel depends on the number of layers");
    u_env.check_counters();
    sb.check_accuracy(4 * 256 * 256);
    if (sb.underflow_cycles[0] + sb.underflow_cycles[1] != 0) sb.error("underflow cycles seen");
    u_env.finish();
  end

endmodule
