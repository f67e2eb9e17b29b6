../../../rtl/slv_pkg.sv
../../../rtl/fp/slv_fp_pkg.sv
../../../rtl/lib/slv_ram_1r1w.sv
../../../rtl/lib/slv_delay.sv
../../../rtl/fp/slv_fp_fma.sv
../../../rtl/slv_setup_seed.sv
../../../rtl/slv_setup_program.sv
../../../rtl/slv_setup_operand.sv
../../../rtl/slv_setup.sv
../../../rtl/slv_xform_table.sv
../../../rtl/check/slv_setup_check.sv
