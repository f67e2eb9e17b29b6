# =============================================================================
# slv_stream_out.sby : proofs of the stream output port rules and order
# =============================================================================

[tasks]
prove
order

[options]
mode prove

[engines]
abc pdr

[script]
prove: read_slang slv_pkg.sv slv_ram_1r1w.sv slv_pixel_buffer.sv slv_stream_flight.sv slv_stream_out.sv slv_stream_out_props.sv --top slv_stream_out_props
order: read_slang slv_pkg.sv slv_ram_1r1w.sv slv_pixel_buffer.sv slv_stream_flight.sv slv_stream_out.sv slv_stream_order_props.sv --top slv_stream_order_props
prep
memory_map

[files]
../rtl/slv_pkg.sv
../rtl/lib/slv_ram_1r1w.sv
../rtl/slv_pixel_buffer.sv
../rtl/slv_stream_flight.sv
../rtl/slv_stream_out.sv
prove: slv_stream_out_props.sv
order: slv_stream_order_props.sv
