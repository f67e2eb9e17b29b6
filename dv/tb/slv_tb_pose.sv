// =============================================================================
// slv_tb_pose.sv : head pose source watching the pose window
// =============================================================================

module slv_tb_pose
  import slv_pkg::*;
  import slv_tb_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    output logic      pose_valid,
    input  logic      pose_ready,
    output slv_pose_t pose_data
);

  // Random head motion per slice
  real max_angle = 0.0;
  real max_shift = 0.0;
  bit  active = 1'b0;
  int  window_cycles = 500;
  int  late_windows = 0;
  int  repeat_percent = 25;
  int  sent = 0;

  initial begin
    pose_valid = 1'b0;
    pose_data  = pose_to_bits(pose_identity());
  end

  function automatic slv_pose_t random_pose();
    real ax, ay, az, angle;
    ax    = ($urandom % 2001) / 1000.0 - 1.0;
    ay    = ($urandom % 2001) / 1000.0 - 1.0;
    az    = ($urandom % 2001) / 1000.0 - 1.0;
    angle = (($urandom % 2001) / 1000.0 - 1.0) * max_angle * PI / 180.0;
    return pose_to_bits(
        pose_axis_angle(
            ax,
            ay,
            az,
            angle,
            (($urandom % 2001) / 1000.0 - 1.0) * max_shift,
            (($urandom % 2001) / 1000.0 - 1.0) * max_shift,
            (($urandom % 2001) / 1000.0 - 1.0) * max_shift)
    );
  endfunction

  // Hold a pose until it is taken. Driving and sampling happen on the
  // falling edge, where the block's outputs are settled.
  task automatic offer(input slv_pose_t pose);
    pose_data  = pose;
    pose_valid = 1'b1;
    #1;
    while (!(pose_ready === 1'b1 && rst_n)) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    pose_valid = 1'b0;
    pose_data  = slv_pose_t'({7{$urandom}});
    sent++;
  endtask

  // ---------------------------------------------------------------------------
  // One pose per window, at a random point of it
  // ---------------------------------------------------------------------------
  initial begin
    int delay;
    forever begin
      @(negedge clk);
      if (!active || !rst_n || pose_ready !== 1'b1) continue;
      // Skip the asked number of windows, then offer just after the last
      // one closes, so that the pose waits for the next window
      if (late_windows > 0) begin
        late_windows--;
        while (pose_ready === 1'b1) @(negedge clk);
        if (late_windows == 0) offer(random_pose());
        continue;
      end
      delay = $urandom % (window_cycles * 3 / 4 + 1);
      repeat (delay) @(negedge clk);
      offer(random_pose());
      if ($urandom % 100 < repeat_percent) begin
        repeat ($urandom % 8) @(negedge clk);
        if (pose_ready === 1'b1) offer(random_pose());
      end
      while (pose_ready === 1'b1) @(negedge clk);
    end
  end

  // ---------------------------------------------------------------------------
  // A pose on offer in every cycle, a new one after each handshake
  // ---------------------------------------------------------------------------
  // Placed last, so that the processes above keep their random streams
  bit every_cycle = 1'b0;

  initial begin
    bit taken;
    taken = 1'b0;
    forever begin
      @(negedge clk);
      #1;
      if (!every_cycle) begin
        taken = 1'b0;
        continue;
      end
      if (taken || pose_valid !== 1'b1) pose_data = random_pose();
      if (taken) sent++;
      pose_valid = 1'b1;
      taken = pose_ready === 1'b1 && rst_n === 1'b1;
    end
  end

endmodule
