slv_tb_pkg.sv
slv_tb_sb_pkg.sv
slv_tb_apb.sv
slv_tb_pose.sv
slv_tb_display.sv
slv_tb_stream.sv
slv_tb_axi_mem.sv
slv_tb_lane_probe.sv
slv_tb_env.sv
