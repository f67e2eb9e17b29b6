# =============================================================================
# config.mk : layout of one unit in the open flow on ASAP7
# =============================================================================
# PNR_UNIT names the unit, PNR_NETLIST its synthesized netlist.

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# Port delays count from the clock at one of the unit's registers (see the SDC)
export PORT_REFERENCE_PIN  = 1

# -----------------------------------------------------------------------------
# Register file macros
# -----------------------------------------------------------------------------
# The LEFs are the copies that syn/syn.mk writes into PNR_MACRO_LEF_DIR.
PNR_MACROS                 = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ifeq ($(PNR_MACRO_LEF_DIR),)
$(error PNR_MACRO_LEF_DIR is not set)
endif
export ADDITIONAL_LEFS     = $(PNR_MACROS:%=$(PNR_MACRO_LEF_DIR)/%.lef)
export ADDITIONAL_LIBS     = $(PNR_MACROS:%=$(FLOW_HOME)/platforms/asap7/lib/NLDM/%.lib)
export GDS_ALLOW_EMPTY     = fake.*

# The signal pins of a register file macro lie on M4 along one side edge (210
# pins on the 33.6 um edge of fakeregfile_128x64). The macros keep a 10 um
# halo for their wires, and units with many macros have a core sized for the
# halos rather than for their cells.
export MACRO_PLACE_HALO    = 10 10

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   ?= 45
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= 0.60

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The flow optimizes at the slow corner and repairs hold at both.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export HOLD_SLACK_MARGIN  ?= 20

# -----------------------------------------------------------------------------
# Settings of single units
# -----------------------------------------------------------------------------
# The lane has about 12,000 ports, which need a longer edge than its cells do
# at 45%.
ifeq ($(PNR_UNIT),slv_lane)
export CORE_UTILIZATION    = 25
endif

# The register file, the crossing and the slice setup bring every
# configuration field or transform out to a port (about 7,200, 18,300 and
# 7,300 ports), more than the edges of their cores hold on two layers. Their
# pins go on four layers at one track apart.
ifneq ($(filter $(PNR_UNIT),slv_regs slv_cfg_cdc slv_setup),)
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif
# At 30% the crossing's edge pins left one short on M6 between a port wire and
# the next pin, which the router could not clear.
ifeq ($(PNR_UNIT),slv_cfg_cdc)
export CORE_UTILIZATION    = 25
endif

# Macro-heavy units: 45 macros in the stream output, 70 in the texel fetch,
# 45 in the transform table and 12 in the slice setup, whose cells are few.
# At 45% the transform table's global route overflowed at the die edge beside
# its macros.
ifeq ($(PNR_UNIT),slv_stream_out)
export CORE_UTILIZATION    = 15
endif
ifeq ($(PNR_UNIT),slv_texel_fetch)
export CORE_UTILIZATION    = 30
endif
ifeq ($(PNR_UNIT),slv_setup)
export CORE_UTILIZATION    = 20
endif
ifeq ($(PNR_UNIT),slv_xform_table)
export CORE_UTILIZATION    = 30
endif
