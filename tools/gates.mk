# =============================================================================
# gates.mk : command line of the gate-level simulation
# =============================================================================

# $(call GATES_SIM_RUN,sources,top,seed,arguments,macros)
# The cells run without their timing paths and checks. No option gives the
# flops a start value, so every one of them starts unknown.
GATES_SIM_RUN = $(SIM) sim -nospecify \
                $(foreach m,$5,+define+$m) \
                $(foreach s,$1,$(if $(filter %.f,$s),-F $(abspath $s),$(abspath $s))) \
                --top $2 --seed $3 \
                $(foreach a,$4,$(if $(filter +%,$a),$a,-G$a))
