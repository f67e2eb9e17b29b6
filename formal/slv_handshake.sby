# =============================================================================
# slv_handshake.sby : proof of the four-phase crossing on two clocks
# =============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 60
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang slv_sync_bit.sv slv_handshake_req.sv slv_handshake_ack.sv slv_handshake_props.sv --top slv_handshake_props
prep -top slv_handshake_props

[files]
../rtl/lib/slv_sync_bit.sv
../rtl/lib/slv_handshake_req.sv
../rtl/lib/slv_handshake_ack.sv
slv_handshake_props.sv
