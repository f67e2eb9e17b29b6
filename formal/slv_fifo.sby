# =============================================================================
# slv_fifo.sby : proofs of the FIFO, register and RAM storage
# =============================================================================

[tasks]
flops
flops_pow2
ram

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang slv_fifo.sv slv_fifo_props.sv --top slv_fifo_props -G DEPTH=3
flops_pow2: read_slang slv_fifo.sv slv_fifo_props.sv --top slv_fifo_props -G DEPTH=4
ram: read_slang slv_ram_1r1w.sv slv_fifo.sv slv_fifo_props.sv --top slv_fifo_props -G DEPTH=5 -G RAM_MIN_DEPTH=4
prep -top slv_fifo_props
memory_map

[files]
../rtl/lib/slv_ram_1r1w.sv
../rtl/lib/slv_fifo.sv
slv_fifo_props.sv
