# =============================================================================
# syn.mk : synthesis of the block and of each unit alone
# =============================================================================

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# ASAP7 at the slow corner (SS), regular threshold cells as in the layout
# flow's default, and the register file macros that the RAM wrapper maps to.
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR  := $(PLATFORM_DIR)/lib/NLDM
SYN_LEF_DIR  := $(PLATFORM_DIR)/lef
SYN_MACROS   := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

SYN_LIBS := $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
            $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
            $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
            $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
            $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
            $(SYN_MACROS:%=$(SYN_LIB_DIR)/%.lib)
SYN_LEFS := $(SYN_LEF_DIR)/asap7_tech_1x_201209.lef \
            $(SYN_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
            $(SYN_MACROS:%=$(SYN_LEF_DIR)/%.lef)

# Cells that the layout flow bars on this platform
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Designs
# -----------------------------------------------------------------------------
SYN_LIST    := syn/slv_syn.f
SYN_DEFINES := SLV_SYNTH_MACROS
SYN_UNITS   := slv_setup slv_frame_ctrl slv_lane slv_texel_fetch slv_axi_read \
               slv_binner slv_raygen slv_filter slv_blend slv_stream_out \
               slv_regs slv_cfg_cdc slv_grid_fetch slv_xform_table
SYN_BUILD   := $(BUILD)/synth

.PHONY: synth synth-top $(SYN_UNITS:%=synth-%)

# The whole block at the default build, then every unit alone at its defaults
synth:
	@rm -rf $(SYN_BUILD)
	@$(MAKE) --no-print-directory -k synth-top $(SYN_UNITS:%=synth-%) || true
	@$(call SYN_SUMMARY,$(SYN_BUILD),slv_top $(SYN_UNITS))

synth-top:
	@$(call SYN_RUN,$(SYN_BUILD)/slv_top,slv_top,syn/slv_top.sdc,$(BUILD_default))
	@$(MAKE) --no-print-directory synth-cells-slv_top

# Cells and registers of every unit instance in the netlist of a design
# synthesized above, and of the instances one level below each unit
synth-cells-%:
	@python3 syn/unit_cells.py $(SYN_BUILD)/$*/netlist.v \
	  $(SYN_BUILD)/$*/unit_cells.txt $(SYN_BUILD)/$*/part_cells.txt
	@echo "synth $*: cells by instance in $(SYN_BUILD)/$*/unit_cells.txt and part_cells.txt"

$(SYN_UNITS:%=synth-%): synth-%:
	@$(call SYN_RUN,$(SYN_BUILD)/$*,$*,syn/slv_unit.sdc,)

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The block is too large for one layout run, so each unit is laid out alone
# with its macros, from its own synthesis at its default parameters. Units
# that are not being changed come first.
PNR_UNITS := slv_frame_ctrl slv_regs slv_cfg_cdc slv_grid_fetch slv_texel_fetch \
             slv_axi_read slv_stream_out slv_setup slv_raygen slv_binner slv_lane \
             slv_filter slv_blend slv_xform_table
PNR_BUILD := $(BUILD)/pnr

# The platform's register file LEFs leave M4 open for 0.1 um inside both side
# edges, next to the signal pins and the M4 supply straps, and the router left
# thousands of spacing faults there. The layout reads copies whose M4
# obstruction covers the whole macro, as the platform's RAM macros do.
PNR_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export PNR_MACRO_LEF_DIR := $(abspath $(PNR_BUILD)/macros)

$(PNR_MACRO_LEF_DIR)/%.lef: $(SYN_LEF_DIR)/%.lef
	@mkdir -p $(@D)
	@awk '$$1 == "SIZE" { width = $$2; height = $$4 } \
	      $$1 == "OBS" { obs = 1 } \
	      obs && $$1 == "LAYER" { layer = $$2 } \
	      obs && layer == "M4" && $$1 == "RECT" { $$0 = "    RECT 0 0 " width " " height " ;"; fixed++ } \
	      { print } \
	      END { exit fixed != 1 }' $< >$@ || { rm -f $@; echo "pnr: no M4 obstruction in $<"; exit 1; }

# Units laid out from the netlists of their proved parts (section below)
PNR_PARTS_UNITS := slv_binner
PNR_WHOLE_UNITS := $(filter-out $(PNR_PARTS_UNITS),$(PNR_UNITS))

.PHONY: pnr $(PNR_UNITS:%=pnr-%) $(PNR_UNITS:%=layout-%) $(PNR_UNITS:%=equiv-%)

pnr:
	@$(MAKE) --no-print-directory -k $(PNR_UNITS:%=pnr-%) || true
	@$(call PNR_SUMMARY,$(PNR_BUILD),$(PNR_UNITS))

# Layout with its checks, then the proof of the routed unit
$(PNR_UNITS:%=pnr-%): pnr-%:
	@$(MAKE) --no-print-directory layout-$*
	@$(MAKE) --no-print-directory equiv-$*

# Synthesis with the stages for the proof, layout, timing at both corners
$(PNR_WHOLE_UNITS:%=layout-%): layout-%: $(PNR_MACROS:%=$(PNR_MACRO_LEF_DIR)/%.lef)
	@rm -rf $(PNR_BUILD)/$*
	@$(call SYN_RUN,$(PNR_BUILD)/$*/synth,$*,syn/slv_unit.sdc,,stages)
	@$(call PNR_RUN,$(PNR_BUILD)/$*,$*)
	@$(call PNR_REPORT,$(PNR_BUILD)/$*,$*)

# Equivalence of the routed unit to its RTL
$(PNR_WHOLE_UNITS:%=equiv-%): equiv-%:
	@$(call PNR_EQUIV,$(PNR_BUILD)/$*,$*)

# A unit proved in parts is laid out from the parts' netlists joined into one
# design, so that no cell crosses a border that the proofs did not. The
# parts are proved first, and the joined netlist is only written when every
# part is equivalent.
$(PNR_PARTS_UNITS:%=layout-%): layout-%: $(PNR_MACROS:%=$(PNR_MACRO_LEF_DIR)/%.lef)
	@rm -rf $(PNR_BUILD)/$*
	@$(MAKE) --no-print-directory equiv-rtl-$* EQUIV_PARAMS=
	@mkdir -p $(PNR_BUILD)/$*/synth
	@cp $(EQUIV_BUILD)/$*_parts.v $(PNR_BUILD)/$*/synth/netlist.v
	@cp $(EQUIV_BUILD)/$*_parts.txt $(PNR_BUILD)/$*/synth/parts.txt
	@$(call PNR_RUN,$(PNR_BUILD)/$*,$*)
	@$(call PNR_REPORT,$(PNR_BUILD)/$*,$*)

# The parts are proved again from the current RTL, their joined netlist must
# be the one that was laid out, and the routed netlist is proved equal to it
$(PNR_PARTS_UNITS:%=equiv-%): equiv-%:
	@rm -f $(PNR_BUILD)/$*/equiv.txt
	@$(MAKE) --no-print-directory equiv-rtl-$* EQUIV_PARAMS=
	@cmp -s $(EQUIV_BUILD)/$*_parts.v $(PNR_BUILD)/$*/synth/netlist.v || \
	  { echo "equiv $*: FAILED (the parts' netlist is not the one in $(PNR_BUILD)/$*/synth)"; exit 1; }
	@$(call PNR_LAYOUT_EQUIV,$(PNR_BUILD)/$*,$*)

# -----------------------------------------------------------------------------
# Equivalence from the RTL alone
# -----------------------------------------------------------------------------
# A unit or one of its sub-modules is synthesized for the proof alone and its
# netlist proved equal to its RTL, without layout. EQUIV_PARAMS gives reduced
# parameters, and the modules of EQUIV_CUT stay boxes in both designs, to be
# proved by runs of their own. Each parameter set and cut has its own folder.
EQUIV_BUILD  := $(BUILD)/equiv
EQUIV_PARAMS ?=
EQUIV_CUT    ?=
EQUIV_CORES  ?= 2
equiv_folder  = $(EQUIV_BUILD)/$1$(subst $() ,,$(subst =,,$(foreach p,$(EQUIV_PARAMS),_$p) $(foreach m,$(EQUIV_CUT),_cut_$m)))

# A unit proved whole, or one part of a unit proved in parts
define EQUIV_RUN
	@rm -f $(call equiv_folder,$*)/equiv.txt
	@$(call SYN_RUN,$(call equiv_folder,$*)/synth,$*,syn/slv_unit.sdc,$(EQUIV_PARAMS),stages,$(EQUIV_CUT))
	@$(call RTL_EQUIV,$(call equiv_folder,$*),$*)
endef

equiv-rtl-%:
	$(EQUIV_RUN)

equiv-run-%:
	$(EQUIV_RUN)

# The binner's 506,170 cells are proved in parts. Its top is proved with the
# modules below kept as boxes, and each box alone at the parameters of its
# instance, cut again at its floating-point units, which are proved once
# each. The folders of the parts are those of equiv-run-<module>, and the
# table of parts goes to build/equiv/<unit>_parts.txt.
EQUIV_SPLIT_UNITS := slv_binner
EQUIV_FP_UNITS    := slv_fp_add slv_fp_mul slv_fp_fma slv_fp_recip slv_fp_sqrt slv_fp_atan2

EQUIV_CUT_slv_binner          := slv_binner_prep slv_binner_cylinder slv_binner_test \
                                 slv_binner_extent slv_binner_pack
EQUIV_CUT_slv_binner_prep     := $(EQUIV_FP_UNITS)
EQUIV_CUT_slv_binner_cylinder := $(EQUIV_FP_UNITS)

# One proof at a time, each within 6 GB
$(EQUIV_SPLIT_UNITS:%=equiv-rtl-%): export EQUIV_MEMORY := 6
$(EQUIV_SPLIT_UNITS:%=equiv-rtl-%): equiv-rtl-%:
	@$(call PARTS_EQUIV,$*)
