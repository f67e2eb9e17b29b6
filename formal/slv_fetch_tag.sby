# =============================================================================
# slv_fetch_tag.sby : proof of the texel fetch tag pipeline
# =============================================================================

[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang slv_pkg.sv slv_fifo.sv slv_fetch_tag.sv slv_fetch_fill.sv slv_fetch_tag_props.sv --top slv_fetch_tag_props
prep -top slv_fetch_tag_props

[files]
../rtl/slv_pkg.sv
../rtl/lib/slv_fifo.sv
../rtl/slv_fetch_tag.sv
../rtl/slv_fetch_fill.sv
slv_fetch_tag_props.sv
