slv_pkg.sv
lib/slv_ram_1r1w.sv
lib/slv_ram_1rw.sv
lib/slv_sync_bit.sv
lib/slv_sync_pulse.sv
lib/slv_handshake_req.sv
lib/slv_handshake_ack.sv
lib/slv_rr_arbiter.sv
lib/slv_delay.sv
lib/slv_fifo.sv
fp/slv_fp_pkg.sv
fp/slv_fp_add.sv
fp/slv_fp_mul.sv
fp/slv_fp_fma.sv
fp/slv_fp_recip.sv
fp/slv_fp_sqrt.sv
fp/slv_fp_atan2.sv
fp/slv_fp_to_fixed.sv
fp/slv_fp_log2.sv
slv_regs.sv
slv_cfg_event_sync.sv
slv_cfg_levels.sv
slv_cfg_take.sv
slv_cfg_counters.sv
slv_cfg_cdc.sv
slv_frame_ctrl.sv
slv_setup_seed.sv
slv_setup_program.sv
slv_setup_operand.sv
slv_setup.sv
slv_grid_ring.sv
slv_grid_fetch.sv
slv_axi_read.sv
slv_xform_table.sv
slv_binner_pkg.sv
slv_binner_extent.sv
slv_binner_project.sv
slv_binner_clip.sv
slv_binner_prep.sv
slv_binner_test.sv
slv_binner_pack.sv
slv_binner_eye.sv
slv_binner_arc.sv
slv_binner_plane.sv
slv_binner_cylinder.sv
slv_binner.sv
slv_raygen_pkg.sv
slv_raygen_interp.sv
slv_raygen_walk.sv
slv_raygen.sv
slv_lane_pipe.sv
slv_lane_level.sv
slv_lane.sv
slv_fetch_gather.sv
slv_fetch_tag.sv
slv_fetch_fill.sv
slv_fetch_slice.sv
slv_texel_fetch.sv
slv_srgb_table.sv
slv_filter_unpack.sv
slv_filter.sv
slv_blend_order.sv
slv_blend.sv
slv_pixel_buffer.sv
slv_stream_flight.sv
slv_stream_out.sv
slv_eye.sv
slv_top.sv
