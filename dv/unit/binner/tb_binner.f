../../../rtl/slv_pkg.sv
../../../rtl/fp/slv_fp_pkg.sv
../../../rtl/fp/slv_fp_add.sv
../../../rtl/fp/slv_fp_mul.sv
../../../rtl/fp/slv_fp_fma.sv
../../../rtl/fp/slv_fp_recip.sv
../../../rtl/fp/slv_fp_to_fixed.sv
../../../rtl/lib/slv_delay.sv
../../../rtl/lib/slv_ram_1r1w.sv
../../../rtl/lib/slv_fifo.sv
../../../rtl/slv_binner_pkg.sv
../../../rtl/slv_binner_align.sv
../../../rtl/slv_binner_prep.sv
../../../rtl/slv_binner_test.sv
../../../rtl/slv_binner_pack.sv
../../../rtl/slv_binner.sv
../../../rtl/check/slv_binner_check.sv
