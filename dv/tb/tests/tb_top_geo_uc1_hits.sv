// =============================================================================
// tb_top_geo_uc1_hits.sv : use case 1 with every kept hit sampled
// =============================================================================

module tb_top_geo_uc1_hits #(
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
      .TEST_NAME      ("geo_uc1_hits"),
      .WATCHDOG_CYCLES(700_000)
  ) u_env ();

  longint image_samples[EYES][LANES_PER_EYE][LAYER_LIMIT];

  for (genvar e = 0; e < EYES; e++) begin : g_image_eye
    for (genvar l = 0; l < LANES_PER_EYE; l++) begin : g_image_lane
      tb_geom_image_check #(
          .EYE(e)
      ) u_check (
          .clk          (u_env.clk),
          .rst_n        (u_env.rst_n),
          .valid        (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid),
          .tag          (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag),
          .sample       (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.sample),
          .layer_samples(image_samples[e][l])
      );

      tb_geo_hit_record #(
          .EYE(e)
      ) u_record (
          .clk   (u_env.clk),
          .rst_n (u_env.rst_n),
          .valid (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.valid),
          .tag   (u_env.g_probe_eye[e].g_probe_lane[l].u_probe.tag),
          .sample(u_env.g_probe_eye[e].g_probe_lane[l].u_probe.sample)
      );
    end
  end


  initial begin
    u_env.reset_all();
    u_env.set_display();
    u_env.set_optics();
    u_env.set_background(30'($urandom));
    for (int n = 0; n < 4; n++)
    u_env.write_layer(n * (MAX_LAYERS / 4) + int'($urandom % (MAX_LAYERS / 4)), u_env.random_quad(
                      30 + n));
    u_env.commit();
    u_env.u_pose.max_angle = 4.0;
    u_env.u_pose.max_shift = 0.03;
    u_env.start();
    u_env.wait_frames(1);
    u_env.stop();
    u_env.check_counters();
    tb_geo_hits_pkg::check_whole_eyes();
    sb.check_accuracy(2 * 256 * 256);
    u_env.finish();
  end

endmodule
