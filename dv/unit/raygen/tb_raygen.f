../../../rtl/slv_pkg.sv
../../../rtl/fp/slv_fp_pkg.sv
../../../rtl/fp/slv_fp_add.sv
../../../rtl/fp/slv_fp_mul.sv
../../../rtl/fp/slv_fp_fma.sv
../../../rtl/lib/slv_delay.sv
../../../rtl/slv_raygen_pkg.sv
../../../rtl/slv_raygen_interp.sv
../../../rtl/slv_raygen_walk.sv
../../../rtl/slv_raygen.sv
../../../rtl/check/slv_raygen_check.sv
