# =============================================================================
# tools.mk : command lines of the simulator and the synthesis reader
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
SIM := poppy

# Compile threads of each run. Poppy compiles while it simulates, by default
# on many threads. Every thread beyond the first adds processor time without
# shortening a run when make already runs one test per core, so one is used.
SIM_BUILD_THREADS ?= 1

# $(call SIM_RUN,sources,top,seed,arguments)
# Sources are .f lists (paths relative to the list) or single files. Arguments
# are NAME=VALUE parameters of the top or +plusargs.
SIM_RUN = $(SIM) sim --build-threads $(SIM_BUILD_THREADS) \
          $(foreach s,$1,$(if $(filter %.f,$s),-F $(abspath $s),$(abspath $s))) \
          --top $2 --seed $3 \
          $(foreach a,$4,$(if $(filter +%,$a),$a,-G$a))

# -----------------------------------------------------------------------------
# Elaboration check by the synthesis reader
# -----------------------------------------------------------------------------
# $(call ELAB_RUN,folder,file list,top,NAME=VALUE parameters)
ELAB_RUN = tools/elab.sh $1 $2 $3 $4

# -----------------------------------------------------------------------------
# Versions
# -----------------------------------------------------------------------------
.PHONY: versions
versions:
	@for tool in poppy gatesyn laypnr eqcheck; do $$tool --version | head -n 1; done
