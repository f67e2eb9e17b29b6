check/slv_ram_1r1w_check.sv
check/slv_ram_1rw_check.sv
check/slv_sync_bit_check.sv
check/slv_sync_pulse_check.sv
check/slv_handshake_req_check.sv
check/slv_handshake_ack_check.sv
check/slv_handshake_pair_check.sv
check/slv_rr_arbiter_check.sv
check/slv_delay_check.sv
check/slv_fifo_check.sv
check/slv_blend_check.sv
check/slv_regs_check.sv
check/slv_cfg_cdc_check.sv
check/slv_cfg_counters_check.sv
check/slv_fetch_tag_check.sv
check/slv_texel_fetch_check.sv
check/slv_axi_read_check.sv
check/slv_stream_out_check.sv
check/slv_stream_flight_check.sv
check/slv_lane_check.sv
check/slv_setup_check.sv
check/slv_frame_ctrl_check.sv
check/slv_grid_fetch_check.sv
check/slv_raygen_check.sv
check/slv_binner_check.sv
check/slv_binner_cylinder_check.sv
