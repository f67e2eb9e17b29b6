# =============================================================================
# slv_fetch_tag.sby : proof of the texel fetch tag pipeline
# =============================================================================

[tasks]
lines4
lines8

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
lines4: read_slang slv_pkg.sv slv_fifo.sv slv_fetch_tag.sv slv_fetch_fill.sv slv_fetch_tag_props.sv --top slv_fetch_tag_props -G SLICE_LINES=4 -G LINE_VALUES_W=3
lines8: read_slang slv_pkg.sv slv_fifo.sv slv_fetch_tag.sv slv_fetch_fill.sv slv_fetch_tag_props.sv --top slv_fetch_tag_props -G SLICE_LINES=8 -G LINE_VALUES_W=4
prep -top slv_fetch_tag_props

[files]
../rtl/slv_pkg.sv
../rtl/lib/slv_fifo.sv
../rtl/slv_fetch_tag.sv
../rtl/slv_fetch_fill.sv
slv_fetch_tag_props.sv
