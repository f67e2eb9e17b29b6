# =============================================================================
# slv_rr_arbiter.sby : proofs of the round-robin arbiter
# =============================================================================

[tasks]
three
nine

[options]
mode prove

[engines]
abc pdr

[script]
three: read_slang slv_rr_arbiter.sv slv_rr_arbiter_props.sv --top slv_rr_arbiter_props -G N=3
nine: read_slang slv_rr_arbiter.sv slv_rr_arbiter_props.sv --top slv_rr_arbiter_props -G N=9
prep -top slv_rr_arbiter_props

[files]
../rtl/lib/slv_rr_arbiter.sv
slv_rr_arbiter_props.sv
