slv_pkg.sv
slv_regs.sv
slv_cfg_cdc.sv
slv_frame_ctrl.sv
slv_setup.sv
slv_grid_fetch.sv
slv_axi_read.sv
slv_xform_table.sv
slv_binner.sv
slv_raygen.sv
slv_lane.sv
slv_texel_fetch.sv
slv_filter.sv
slv_blend.sv
slv_stream_out.sv
slv_eye.sv
slv_top.sv
