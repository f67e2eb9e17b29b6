# =============================================================================
# synth.mk : command lines of synthesis
# =============================================================================

SYN_THREADS ?= $(NPROC)
SYN_FIGURES ?= pin_trees 8

# $(call SYN_RUN,folder,top,constraints,NAME=VALUE parameters,stages folder,boxes)
# The stages folder, inside the run folder, is written for eqcheck when named.
# Modules named as boxes are not built, for a proof cut at them.
SYN_RUN = rm -rf $1 && mkdir -p $1 && \
          SYN_TOP=$2 SYN_OUT=$1 SYN_LIST=$(SYN_LIST) SYN_SDC=$3 SYN_PARAMS="$4" \
          SYN_STAGES=$(if $5,$(abspath $1/$5)) SYN_BLACKBOXES="$6" \
          SYN_DEFINES="$(SYN_DEFINES)" SYN_LIBS="$(SYN_LIBS)" SYN_LEFS="$(SYN_LEFS)" \
          SYN_DONT_USE="$(SYN_DONT_USE)" SYN_THREADS=$(SYN_THREADS) SYN_FIGURES="$(SYN_FIGURES)" \
          tools/synth_run.sh $1 $2

# $(call SYN_SUMMARY,folder,designs)
SYN_SUMMARY = tools/synth_summary.sh $1 $2
