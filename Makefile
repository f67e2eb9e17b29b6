# =============================================================================
# Makefile : lint, tests, elaboration check and formatting
# =============================================================================

include tools/tools.mk

SHELL        := /bin/bash
BUILD        := build
NPROC        ?= $(shell nproc)
TEST_LIST    := dv/tests.list
LONG_LIST    := dv/tests_long.list
# Wall-clock limit per test. Top-level tests take 12 to 330 s of processor
# time each, and a full parallel run shares the cores among them. Under a
# heavy load the simulator can start a run anew, which has taken a test past
# 900 s, so the limit leaves room for that.
TEST_TIMEOUT  ?= 1800
# Known failures get a shorter limit, so that hung ones cannot stretch the run
KNOWN_TIMEOUT ?= 30
# Tests of the long list run outside CI, in make test-long or alone
LONG_TIMEOUT  ?= 14400

RTL_LIST   := rtl/slv_rtl.f
CHECK_LIST := rtl/slv_check.f
WAIVERS    := rtl/lint/waivers.vlt
TOP        := slv_top

LIB_MODULES := slv_fifo slv_ram_1r1w slv_ram_1rw slv_sync_bit slv_sync_pulse \
               slv_handshake_req slv_handshake_ack slv_rr_arbiter slv_delay

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
BUILDS         := default smallest lanes3 cache64
BUILD_default  := MAX_LAYERS=16 LANES_PER_EYE=4 CACHE_KIB=32 MAX_WIDTH=1920
BUILD_smallest := MAX_LAYERS=4 LANES_PER_EYE=2 CACHE_KIB=8 MAX_WIDTH=256
BUILD_lanes3   := MAX_LAYERS=16 LANES_PER_EYE=3 CACHE_KIB=32 MAX_WIDTH=1920
BUILD_cache64  := MAX_LAYERS=16 LANES_PER_EYE=4 CACHE_KIB=64 MAX_WIDTH=1920
ELAB_BUILDS    := default smallest

.PHONY: all lint test test-long unit coverage coverage-full mutants elab format model FORCE
all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only --quiet -Wall $(WAIVERS)

LIB_FILES  := $(addprefix rtl/,$(shell grep '^lib/' $(RTL_LIST)))
LIB_CHECKS := $(LIB_MODULES:%=rtl/check/%_check.sv)

# The builds are linted in parallel, each one's messages kept together
lint:
	@$(MAKE) --no-print-directory --output-sync=target -j$(NPROC) $(BUILDS:%=lint-%) lint-check lint-lib

lint-%:
	@echo "lint $*: $(BUILD_$*)"
	@$(VERILATOR_LINT) -F $(RTL_LIST) --top-module $(TOP) $(BUILD_$*:%=-G%)
	@slang -q -Werror -F $(RTL_LIST) --top $(TOP) $(BUILD_$*:%=-G%)

lint-check:
	@echo "lint checkers bound into $(TOP)"
	@$(VERILATOR_LINT) -F $(RTL_LIST) -F $(CHECK_LIST) --top-module $(TOP)
	@slang -q -Werror -F $(RTL_LIST) -F $(CHECK_LIST) --top $(TOP)

# Every library module with its checkers, and the FIFO on a RAM
lint-lib:
	@echo "lint library modules with their checkers"
	@for module in $(LIB_MODULES); do \
	  $(VERILATOR_LINT) $(LIB_FILES) $(LIB_CHECKS) --top-module $$module || exit 1; \
	  slang -q -Werror $(LIB_FILES) $(LIB_CHECKS) --top $$module || exit 1; \
	done
	@$(VERILATOR_LINT) $(LIB_FILES) $(LIB_CHECKS) --top-module slv_fifo -GDEPTH=64

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
TESTS      := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $(TEST_LIST))
LONG_TESTS := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $(LONG_LIST))

# $(call test_field,name,first field[,last field])
test_field = $(shell awk -v name=$1 '$$1 == name { for (i = $2; i <= $(or $3,$2) && i <= NF; i++) print $$i }' $(TEST_LIST) $(LONG_LIST))

# $(call test_timeout,name)
test_timeout = $(if $(filter $1,$(LONG_TESTS)),$(LONG_TIMEOUT),$(if $(filter yes,$(call test_field,$1,5)),$(KNOWN_TIMEOUT),$(TEST_TIMEOUT)))

# Top-level tests start first, so that the short unit tests fill the cores
# at the end of the run
test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j$(NPROC) \
	  $(patsubst %,$(BUILD)/test/%/result,$(filter top_%,$(TESTS)) $(filter-out top_%,$(TESTS))) || true
	@dv/report_tests.sh $(BUILD)/test $(TESTS)

# The long list, in the same folders as make test but with its own summary,
# so that a release can run make test test-long
test-long:
	@rm -rf $(LONG_TESTS:%=$(BUILD)/test/%)
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(LONG_TESTS:%=$(BUILD)/test/%/result) || true
	@SUMMARY=summary_long dv/report_tests.sh $(BUILD)/test $(LONG_TESTS)

test-%:
	@$(if $(filter $*,$(TESTS) $(LONG_TESTS)),,echo "no test named $* in $(TEST_LIST) or $(LONG_LIST)"; exit 1)
	@$(MAKE) --no-print-directory $(BUILD)/test/$*/result
	@dv/report_tests.sh $(BUILD)/test $*

unit:
	@$(MAKE) --no-print-directory test-$(UNIT)

$(BUILD)/test/%/result: FORCE
	@dv/run_test.sh $* $(@D) $(call test_timeout,$*) $(call test_field,$*,5) \
	  $(call SIM_RUN,$(subst $(comma), ,$(call test_field,$*,3)),$(call test_field,$*,2),$(call test_field,$*,4),$(call test_field,$*,6,99))

comma := ,

# -----------------------------------------------------------------------------
# Line and branch coverage
# -----------------------------------------------------------------------------
# Tests with the same top, sources and parameters share one Verilator build,
# named after the first of them, and each test runs on it with its own seed
# and plusargs. Errors do not stop a run, so that a failing test still
# writes its points and prints its own verdict. ccache keeps the Verilator
# runtime, which every build compiles alike.
#
# A unit build is compiled at -O0 on one job, because the C++ compiler takes
# most of its time, its run lasts seconds and make runs one build per core.
# A top-level build is compiled at -O1, and at -O0 for the code that runs
# once, on two jobs, because its run simulates a whole frame and its build is
# the longest of the target. Both build faster than at Verilator's default.
#
# Only rtl/ outside the checkers is counted, so COVER_CONTROL turns coverage
# off in every other file. The testbenches and the reference model then add
# no counters to the generated C++.
COVER_TARGET     := 90
COVER_EXCLUSIONS := dv/coverage_exclusions.tsv
COVER_POINTS     := dv/cover_points.tsv
COVER_CONTROL    := dv/coverage.vlt
# A top-level build takes 10 to 20 minutes of processor time, so only the
# tests of COVER_TOP_TESTS join the unit tests. coverage-full runs them all.
# The limits tests share one build and reach points that no unit test can.
COVER_TOP_TESTS  ?= top_limits_levels top_limits_wide top_limits_small
# Unit tests whose builds hold no point, hit or missed, that the rest of the
# set does not also hold and hit, as measured by make coverage at 1d0f85e.
# Leaving them out changes neither figure nor the missed list, and saves
# about half of the step's processor time. COVER_SKIP= runs them again.
COVER_SKIP       ?= binner_lanes2 binner_lanes3 binner_layers4 binner_queued_layers4 \
                    fetch_default fetch_reread fetch_lanes3 fetch_largest \
                    lane_geometry lane_geometry_seed2 raygen regs_cdc \
                    stream_out_wide stream_out_size_change_wide
COVER_TESTS      ?= $(filter-out top_% $(COVER_SKIP),$(TESTS)) $(COVER_TOP_TESTS)
COVER_OPT_UNIT   := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
COVER_OPT_TOP    := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATOR_COVER  := verilator --binary --timing --assert --coverage-line --quiet \
                    -Wno-fatal -Wno-lint -Wno-style --prefix Vsim

# test:build pairs of both lists, since COVER_TOP_TESTS may name long tests
COVER_BUILDS := $(shell awk '!/^[[:space:]]*(\#|$$)/ { key = $$2 " " $$3; \
                  for (i = 6; i <= NF; i++) if ($$i !~ /^\+/) key = key " " $$i; \
                  if (!(key in first)) first[key] = $$1; print $$1 ":" first[key] }' $(TEST_LIST) $(LONG_LIST))
cover_build = $(patsubst $1:%,%,$(filter $1:%,$(COVER_BUILDS)))
COVER_DIR   := $(BUILD)/coverage
# A compile of a top-level build holds up to about 3.7 GB per job, so the
# builds run on no more jobs than the free memory holds at 3.5 GB each
COVER_JOBS  ?= $(shell awk -v cores=$(NPROC) '/^MemAvailable:/ { jobs = int($$2 / 3670016); \
                 if (jobs < 1) jobs = 1; print (jobs < cores ? jobs : cores) }' /proc/meminfo)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache

# Top-level builds start first, as in make test
coverage:
	@rm -rf $(COVER_DIR)
	@echo "coverage: $(COVER_JOBS) jobs"
	@$(MAKE) --no-print-directory -k -j$(COVER_JOBS) \
	  $(patsubst %,$(COVER_DIR)/run/%/coverage.dat,$(filter top_%,$(COVER_TESTS)) $(filter-out top_%,$(COVER_TESTS))) || true
	@for step in build run; do \
	  for folder in $(COVER_DIR)/$$step/*; do \
	    [ -f $$folder/seconds ] && echo "$$(cat $$folder/seconds) $$(cat $$folder/processor 2>/dev/null)"; \
	  done | awk -v step=$$step \
	    '{ sum += $$1; cpu += $$2; if ($$1 > most) most = $$1 } \
	     END { printf "coverage: %d %ss, %d s in all, longest %d s, processor time %d s\n", NR, step, sum, most, cpu }'; \
	done
	@dv/coverage.py $(COVER_TARGET) $(COVER_EXCLUSIONS) $(COVER_POINTS) $(COVER_DIR)/report.txt \
	  $(COVER_TESTS:%=$(COVER_DIR)/run/%/coverage.dat) -- $(TESTS:%=$(BUILD)/test/%/sim.log)

coverage-full:
	@$(MAKE) --no-print-directory coverage COVER_TESTS="$(TESTS)"

$(COVER_DIR)/build/%/obj_dir/Vsim:
	@mkdir -p $(COVER_DIR)/build/$*
	@start=$$(date +%s); TIMEFORMAT='%U %S'; cd $(COVER_DIR)/build/$* && { time $(VERILATOR_COVER) \
	  $(if $(filter top_%,$*),--build-jobs 2 -MAKEFLAGS "OBJCACHE=ccache $(COVER_OPT_TOP)",--build-jobs 1 -MAKEFLAGS "OBJCACHE=ccache $(COVER_OPT_UNIT)") \
	  $(if $(COVER_CONTROL),$(abspath $(COVER_CONTROL))) \
	  $(foreach s,$(subst $(comma), ,$(call test_field,$*,3)),$(if $(filter %.f,$s),-F $(abspath $s),$(abspath $s))) \
	  --top-module $(call test_field,$*,2) $(addprefix -G,$(filter-out +%,$(call test_field,$*,6,99))) \
	  >build.log 2>&1; } 2>times || { echo "coverage build $*: failed, log in $(COVER_DIR)/build/$*/build.log"; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) >seconds; awk '{ print $$1 + $$2 }' times >processor

.SECONDEXPANSION:
$(COVER_DIR)/run/%/coverage.dat: $(COVER_DIR)/build/$$(call cover_build,$$*)/obj_dir/Vsim
	@mkdir -p $(@D)
	@start=$$(date +%s); TIMEFORMAT='%U %S'; cd $(@D) && { time timeout $(TEST_TIMEOUT) $(CURDIR)/$< \
	  +verilator+seed+$(call test_field,$*,4) +verilator+coverage+file+coverage.dat \
	  +verilator+error+limit+1000 \
	  $(filter +%,$(call test_field,$*,6,99)) >sim.log 2>&1 </dev/null; } 2>times; status=$$?; \
	  echo $$(( $$(date +%s) - start )) >seconds; awk '{ print $$1 + $$2 }' times >processor; \
	  echo "coverage run $*: $$(grep -m1 -E '^(PASS|FAIL)' sim.log || echo "no result line, exit status $$status")"

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Runs every fault of dv/mutants.tsv against its test, one row per core
mutants:
	@NPROC=$(NPROC) dv/mutants.sh run

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab: $(ELAB_BUILDS:%=elab-%) elab-lib

elab-%:
	@$(call ELAB_RUN,$(BUILD)/elab/$*,$(RTL_LIST),$(TOP),$(BUILD_$*))

# Library modules on their own, until every one of them is instantiated
elab-lib:
	@for module in $(LIB_MODULES); do \
	  $(call ELAB_RUN,$(BUILD)/elab/$$module,$(RTL_LIST),$$module) || exit 1; \
	done
	@$(call ELAB_RUN,$(BUILD)/elab/slv_fifo_ram,$(RTL_LIST),slv_fifo,DEPTH=64)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# One proof per task of a .sby file in formal/, all run in parallel. A proof
# passes only on a PASS, so a failure, an error or an undecided result fails
# the target. Yosys's ABC needs a short TMPDIR.
FORMAL_TASKS   := slv_fetch_tag.lines4 slv_fetch_tag.lines8 slv_fifo.flops slv_fifo.flops_pow2 slv_fifo.ram \
                  slv_handshake.prove slv_rr_arbiter.three slv_rr_arbiter.nine \
                  slv_stream_out.prove slv_stream_out.order
FORMAL_TIMEOUT ?= 1200

.PHONY: formal
formal:
	@rm -rf $(BUILD)/formal/proofs
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(FORMAL_TASKS:%=$(BUILD)/formal/proofs/%/result) || true
	@cat $(FORMAL_TASKS:%=$(BUILD)/formal/proofs/%/result) 2>/dev/null || true
	@passed=$$(cat $(FORMAL_TASKS:%=$(BUILD)/formal/proofs/%/result) 2>/dev/null | grep -c ' PASS '); \
	  echo "$$passed of $(words $(FORMAL_TASKS)) proofs passed"; \
	  test $$passed -eq $(words $(FORMAL_TASKS))

$(BUILD)/formal/proofs/%/result: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); \
	  (cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(@D)/run \
	    $(basename $*).sby $(patsubst .%,%,$(suffix $*))) >$(@D)/sby.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  result=$$(grep -o -m1 -E 'DONE \([A-Z]+' $(@D)/sby.log | cut -c7-); \
	  [ $$status -eq 0 ] && [ "$$result" = PASS ] || result="$${result:-ERROR} (exit $$status)"; \
	  printf '%-24s %s %ss, log in %s\n' $* "$$result" $$seconds $(@D)/sby.log >$@

# -----------------------------------------------------------------------------
# Formatting
# -----------------------------------------------------------------------------
format:
	@verible-verilog-format --inplace $$(find rtl dv -name '*.sv' | sort)

FORCE:

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Runs outside CI: make synth, make synth-top, make synth-<unit>
include tools/synth.mk
include tools/pnr.mk
include syn/syn.mk

# -----------------------------------------------------------------------------
# Gate level (outside CI)
# -----------------------------------------------------------------------------
# The smallest build is synthesized, then its netlist runs one top-level test
# and a reset from unknown values, with the PDK's cell models in place of rtl/.
include tools/gates.mk

GATES_BUILD   := $(BUILD)/gates
GATES_TIMEOUT ?= 10800
GATES_THREADS ?= 2
GATES_CELLS   := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
                 $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATES_DUT     := rtl/slv_pkg.sv $(GATES_BUILD)/synth/netlist.v syn/models/macro_models.f $(GATES_CELLS)
GATES_TB      := $(GATES_DUT) dv/tb/slv_tb.f
GATES_TESTS   := gates_reset_from_x gates_world_panels

.PHONY: gates gates-synth gates-sim
gates: gates-synth
	@$(MAKE) --no-print-directory gates-sim

# Synthesis runs mostly on one thread, so two leave the cores to the tests.
# The revision is kept with the netlist, marked when rtl/ or syn/ differ from it.
gates-synth: SYN_THREADS = $(GATES_THREADS)
gates-synth:
	@$(call SYN_RUN,$(GATES_BUILD)/synth,$(TOP),syn/slv_top.sdc,$(BUILD_smallest))
	@echo "$$(git rev-parse --short HEAD)$$(git status --porcelain -- rtl syn | grep -q . && echo ', with changes in rtl/ or syn/')" \
	  >$(GATES_BUILD)/synth/revision

# Runs the tests again on the netlist in place, which must exist. They run one
# after the other, because each one holds the whole netlist in several GB.
gates-sim:
	@[ -s $(GATES_BUILD)/synth/netlist.v ] || { echo "gates: no netlist in $(GATES_BUILD)/synth"; exit 1; }
	@$(MAKE) --no-print-directory -k -j1 $(GATES_TESTS:%=$(GATES_BUILD)/%/result) || true
	@dv/report_gates.sh $(GATES_BUILD); record=$$?; dv/report_tests.sh $(GATES_BUILD) $(GATES_TESTS) && exit $$record

$(GATES_BUILD)/gates_reset_from_x/result: FORCE
	@dv/run_test.sh gates_reset_from_x $(@D) $(GATES_TIMEOUT) no \
	  $(call GATES_SIM_RUN,$(GATES_TB) dv/tb/tb_reset_from_x.sv,tb_reset_from_x,1,$(BUILD_smallest),SLV_TB_NETLIST)

$(GATES_BUILD)/gates_world_panels/result: FORCE
	@dv/run_test.sh gates_world_panels $(@D) $(GATES_TIMEOUT) no \
	  $(call GATES_SIM_RUN,$(GATES_TB) dv/tb/tests/tb_top_uc1_world_panels.sv,tb_top_uc1_world_panels,6,$(BUILD_smallest),SLV_TB_NETLIST)

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
MODELS := fill_order tag_pipeline

model: $(MODELS:%=model-%)

model-%:
	@command -v rumur >/dev/null || { echo "model: rumur is missing (apt-get install rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	@rumur model/$*.m --output $(BUILD)/model/$*.c
	@cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@timeout 300 $(BUILD)/model/$* >$(BUILD)/model/$*.log 2>&1; \
	  grep -q 'No error found' $(BUILD)/model/$*.log \
	  && echo "model $*: $$(grep -m1 'states, ' $(BUILD)/model/$*.log | sed 's/^[[:space:]]*//')" \
	  || { echo "model $*: FAIL, see $(BUILD)/model/$*.log"; exit 1; }
