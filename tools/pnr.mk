# =============================================================================
# pnr.mk : command line of the layout flow
# =============================================================================

PNR_EXE ?= /usr/local/bin/laypnr

# $(call PNR_RUN,folder,unit,netlist,constraints)
# The open flow runs with the router in place of its own, from the netlist of
# synthesis, in the folder given.
PNR_RUN = mkdir -p $1 && cd $1 && \
          $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=. \
            PNR_UNIT=$2 PNR_NETLIST=$(abspath $3) PNR_SDC=$(abspath $4) \
            OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NPROC) >flow.log 2>&1

# $(call PNR_REPORT,folder,unit)
# Slack of each corner after routing, then the checks of the routed unit
PNR_REPORT = cd $1 && \
             $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=. \
               PNR_UNIT=$2 PNR_NETLIST=$(abspath $1/synth/netlist.v) PNR_SDC=$(abspath syn/slv_unit.sdc) \
               OPENROAD_EXE=$(PNR_EXE) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl run >report.log 2>&1 && \
             $(CURDIR)/tools/pnr_check.sh . $2

# $(call PNR_EQUIV,folder,unit)
PNR_EQUIV = SYN_LIST=$(SYN_LIST) SYN_DEFINES="$(SYN_DEFINES)" SYN_LIBS="$(SYN_LIBS)" \
            tools/pnr_equiv.sh $1 $2
