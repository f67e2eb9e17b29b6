../../../rtl/slv_pkg.sv
../../../rtl/lib/slv_ram_1r1w.sv
../../../rtl/lib/slv_fifo.sv
../../../rtl/slv_grid_ring.sv
../../../rtl/slv_grid_fetch.sv
../../../rtl/check/slv_grid_fetch_check.sv
