-F ../rtl/slv_rtl.f
../rtl/lib/slv_ram_macro_1r1w.sv
