# =============================================================================
# pnr.mk : command lines of the layout flow and the equivalence proof
# =============================================================================

PNR_EXE   ?= /usr/local/bin/laypnr
PNR_CORES ?= 4

# Flow command in a unit's folder, with the router in place of OpenROAD
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=. \
             PNR_UNIT=$2 PNR_NETLIST=$(abspath $1/synth/netlist.v) PNR_SDC=$(abspath syn/slv_unit.sdc) \
             OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# $(call PNR_RUN,folder,unit)
# Floorplan to final netlist, timed into folder/times.txt
PNR_RUN = cd $1 && start=$$(date +%s) && \
          { $(PNR_FLOW) >flow.log 2>&1; status=$$?; } && \
          echo "layout $$(($$(date +%s) - start))" >>times.txt && \
          { [ $$status -eq 0 ] || { echo "pnr $2: FAILED (flow exit $$status), log in $1/flow.log"; \
            grep -m 5 -E '^\[ERROR|Error' flow.log; exit 1; }; }

# $(call PNR_REPORT,folder,unit)
# Slack of each corner after routing, then the checks of the routed unit
PNR_REPORT = cd $1 && \
             { $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl run >report.log 2>&1 || \
               { echo "pnr $2: FAILED (no timing report), log in $1/report.log"; exit 1; }; } && \
             $(CURDIR)/tools/pnr_check.sh . $2

# $(call PNR_EQUIV,folder,unit)
PNR_EQUIV = SYN_LIST=$(SYN_LIST) SYN_DEFINES="$(SYN_DEFINES)" SYN_LIBS="$(SYN_LIBS)" \
            EQUIV_BUDGET=$(EQUIV_BUDGET) EQUIV_CORES=$(PNR_CORES) EQUIV_BOXES="$(PNR_MACROS)" EQUIV_STEPS="$(EQUIV_STEPS)" \
            tools/pnr_equiv.sh $1 $2

EQUIV_BUDGET ?= 1800
EQUIV_MEMORY ?=
EQUIV_STEPS  ?= synthesis layout

# $(call RTL_EQUIV,folder,unit)
# The netlist of synthesis alone, at EQUIV_PARAMS and cut at EQUIV_CUT
RTL_EQUIV = SYN_LIST=$(SYN_LIST) SYN_DEFINES="$(SYN_DEFINES)" SYN_LIBS="$(SYN_LIBS)" \
            EQUIV_BUDGET=$(EQUIV_BUDGET) EQUIV_CORES=$(EQUIV_CORES) EQUIV_BOXES="$(PNR_MACROS)" \
            EQUIV_PARAMS="$(EQUIV_PARAMS)" EQUIV_CUT="$(EQUIV_CUT)" EQUIV_MEMORY=$(EQUIV_MEMORY) \
            tools/pnr_equiv.sh $1 $2 synthesis

# $(call PARTS_EQUIV,unit)
# The unit in parts, each run by make equiv-run-<module> and cut at the
# modules of its EQUIV_CUT_<module>
PARTS_EQUIV = MAKE="$(MAKE)" EQUIV_BUILD=$(EQUIV_BUILD) EQUIV_PARAMS="$(EQUIV_PARAMS)" \
              $(foreach cut,$(filter EQUIV_CUT_%,$(.VARIABLES)),$(cut)="$($(cut))") \
              tools/equiv_parts.sh $1

# $(call PNR_SUMMARY,folder,units)
PNR_SUMMARY = tools/pnr_summary.sh $1 $2
