# =============================================================================
# slv_stream_out.sby : proof of the stream output port rules
# =============================================================================

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang slv_pkg.sv slv_ram_1r1w.sv slv_pixel_buffer.sv slv_stream_out.sv slv_stream_out_props.sv --top slv_stream_out_props
prep -top slv_stream_out_props
memory_map

[files]
../rtl/slv_pkg.sv
../rtl/lib/slv_ram_1r1w.sv
../rtl/slv_pixel_buffer.sv
../rtl/slv_stream_out.sv
slv_stream_out_props.sv
