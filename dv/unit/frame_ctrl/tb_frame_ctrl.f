../../../rtl/slv_pkg.sv
../../../rtl/slv_frame_ctrl.sv
../../../rtl/check/slv_frame_ctrl_check.sv
