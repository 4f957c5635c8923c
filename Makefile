BUILD ?= build
TOP ?= bqk_top
FILE_LIST ?= rtl/bqk_2sps.f
PYTHON ?= python3
JOBS ?= $(shell nproc)
SUITE_TIMEOUT ?= 900
TARGETS_TIMEOUT ?= 3600

# Each configuration is a comma-separated list of top-level parameters, and
# LOW_CSPR=1 selects the low-CSPR file list. Both lists carry the compensator
# and the Volterra kernel, so CDC=1 and VOLTERRA=1 only set the parameter.
LINT_CONFIGS ?= LANES=14 LANES=140 LANES=14,LOW_CSPR=1 LANES=140,LOW_CSPR=1 \
	LANES=14,CDC=1 LANES=140,CDC=1 LANES=14,LOW_CSPR=1,CDC=1 LANES=140,LOW_CSPR=1,CDC=1 \
	LANES=14,VOLTERRA=1 LANES=140,VOLTERRA=1 LANES=14,LOW_CSPR=1,VOLTERRA=1 \
	LANES=140,LOW_CSPR=1,VOLTERRA=1
LOW_CSPR_FILE_LIST ?= rtl/bqk_lowcspr.f
SYNTH_LANES ?= 140
# The timing build aims at 98 % of the period, so that the layout estimate
# keeps about 50 ps of margin.
SYNTH_AIM ?= 0.98
PNR_LANES ?= 14

TOOLS_DIR := tools
include $(TOOLS_DIR)/tools.mk

# LIBRARIES
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SLOW_LIB_FILES = $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
# Macro libraries go last, because the first library sets the time unit.
MACRO_LIB_FILES = $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
	fakeregfile_32x46.lib \
	fakeregfile_64x64.lib \
	fakeregfile_128x64.lib)
DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Port declarations of the register-file macros behind the RAM wrapper
ELAB_MACRO_PORTS = syn/regfile_ports.sv

LINT_WAIVERS := rtl/lint/bqk.vlt
SLANG_WAIVERS := rtl/lint/slang.f
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP)
SLANG_LINT = slang --top $(TOP) -Wextra -Werror -q

comma := ,
empty :=
space := $(empty) $(empty)
config_name = $(subst =,-,$(subst $(comma),_,$(1)))
config_words = $(subst $(comma), ,$(1))
config_file_list = $(if $(filter LOW_CSPR=1,$(call config_words,$(1))),$(LOW_CSPR_FILE_LIST),$(FILE_LIST))

.PHONY: ci lint test targets elab mutants formal synth synth-unit pnr coverage clean check-file-list check-waivers check-tools

# The checks of ci run in one make -j$(JOBS), longest first. The runners
# take a token of make's jobserver for each simulation, so that no more than
# JOBS of them run at once. The apply tag's proofs are named first, because
# the low-CSPR proofs, which read the whole top, are the longest single jobs of ci.
CI_CHECKS = formal-tag-kernel_lowcspr formal-tag-lowcspr formal-cdc_tag-lowcspr formal-tag-kernel \
	formal-tag-prove formal-cdc_tag-prove test coverage formal mutants lint elab

ci:
	$(MAKE) -j$(JOBS) --keep-going --output-sync=target --no-print-directory $(CI_CHECKS)

# CHECKS
check-file-list:
	@for list in $(sort $(foreach config,$(LINT_CONFIGS),$(call config_file_list,$(config)))); do \
	  test -f $$list || { echo "error: $$list is missing"; exit 1; }; \
	done

check-waivers:
	@awk 'FNR == 1 { reason = 0 } \
	     /^[[:space:]]*$$/ { reason = 0; next } \
	     /^[[:space:]]*(\/\/|#)/ { reason = 1; next } \
	     /lint_off|-Wno-/ { if (!reason) { print FILENAME ":" FNR ": waiver without a reason"; bad = 1 }; next } \
	     { reason = 0 } \
	     END { exit bad }' $(LINT_WAIVERS) $(SLANG_WAIVERS)

check-tools:
	@for tool in $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not installed"; exit 1; }; \
	done

# LINT AND ELABORATION
define config_rules
lint-$(call config_name,$(1)): check-file-list check-waivers
	@echo "lint $(1)"
	$(VERILATOR_LINT) $(addprefix -G,$(call config_words,$(1))) $(LINT_WAIVERS) -f $(call config_file_list,$(1))
	$(SLANG_LINT) $(addprefix -G ,$(call config_words,$(1))) -f $(SLANG_WAIVERS) -f $(call config_file_list,$(1))

elab-$(call config_name,$(1)): check-file-list check-tools
	@echo "elab $(1)"
	$(call ELAB_RUN,$(TOP),$(call config_words,$(1)),$(call config_file_list,$(1)))
endef
$(foreach config,$(LINT_CONFIGS),$(eval $(call config_rules,$(config))))

lint: $(foreach config,$(LINT_CONFIGS),lint-$(call config_name,$(config)))
	@echo "lint passed: $(LINT_CONFIGS)"

elab: $(foreach config,$(LINT_CONFIGS),elab-$(call config_name,$(config)))
	@echo "elab passed: $(LINT_CONFIGS)"

# SIMULATION
test: check-tools
	$(SIM_ENV) $(PYTHON) dv/run_suites.py --build $(BUILD)/test \
	  -j $(JOBS) --timeout $(SUITE_TIMEOUT)

# The 140-lane measurements of the requirements' targets run apart from the
# test target, because they take several minutes.
targets: check-tools
	$(SIM_ENV) $(PYTHON) dv/run_suites.py --build $(BUILD)/targets \
	  --suites-file dv/tests/targets.tsv -j $(JOBS) --timeout $(TARGETS_TIMEOUT)

# MODEL STUDIES
# Runs of the bit-exact and floating-point models alone, whose results the
# LMS, log and upsampler notes quote (not in CI). lms-startup fails while a
# start-up case of the study misses, and cdc-startup while a case behind the
# 80 km bank misses: the convergence from the firmware preload, the hold of
# the least-squares taps or the reset start, on five sampling phases of each
# compensated build. volterra-study fails when the float receiver misses the
# release's accuracy figures, the fixed-point kernel loses more than 0.1 dB of
# the float kernel's gain, or a step pair is unstable at the loop delay of a
# VOLTERRA build. cma-startup fails while a 64-QAM start with the
# constant-modulus stage misses, at 140 lanes or in the reset start at 14.
.PHONY: lms-startup cdc-startup cdc-stage-cost field-budget floor-sweep volterra-study \
  cma-startup

lms-startup:
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/lms_startup.py --build $(BUILD)/lms-startup

cma-startup:
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/cma_startup.py --build $(BUILD)/cma-startup

cdc-startup:
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/cdc_startup.py --build $(BUILD)/cdc-startup

# The compensator's stage cost with a unit bank and with plain delay lines,
# then with the swap moved in steps of 7 cycles, with the first and a later
# frozen window, and at 14 lanes.
CDC_COST_SETTLES = 113,120,127,134,141,148,155,162,169,176
cdc-stage-cost:
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/cdc_stage_cost.py --seeds 123
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/cdc_stage_cost.py --seeds 123 --delays "" \
	  --frozen-only --settle $(CDC_COST_SETTLES)
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/cdc_stage_cost.py --seeds 123 --delays "" \
	  --frozen-only --frozen-wait 1500 --settle $(CDC_COST_SETTLES)
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/cdc_stage_cost.py --lanes 14 --seeds 123 --delays 24,0,14

field-budget:
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/field_budget.py --build both --floor 1 --cache $(BUILD)/stimulus

floor-sweep:
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/floor_sweep.py --cache $(BUILD)/stimulus

VOLTERRA_D_LMS = 20
volterra-study:
	OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/volterra_study.py --build $(BUILD)/volterra-study \
	  --delay $(VOLTERRA_D_LMS) --delay-low-cspr $(VOLTERRA_D_LMS)

mutants: check-tools
	$(SIM_ENV) $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants \
	  -j $(JOBS) --timeout $(SUITE_TIMEOUT)

# Proofs of waived rows that take too long for ci (M026 took 19 minutes on
# the retimed demapper). In ci such a row counts as waived on its reason.
SLOW_PROOF_MUTANTS = $(basename $(notdir $(wildcard dv/mutants/slow/*.eqy)))
.PHONY: mutants-slow
mutants-slow: check-tools
	$(SIM_ENV) $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants-slow \
	  -j $(JOBS) --timeout $(SUITE_TIMEOUT) --proofs dv/mutants/slow \
	  --only $(subst $(space),$(comma),$(SLOW_PROOF_MUTANTS))

# COVERAGE
# Coverage runs every 14-lane suite of both builds, with and without the
# compensator and with the kernel, the kernel's unit suite and the FFT unit
# suites on Verilator. The 140-lane suites are left out. Verilator writes the
# line and branch data as lcov's format, and lcov holds the merged total
# against COVERAGE_MIN in percent, and also the total of each build (the
# suites of one file list) on the RTL files of its list, with the data of the
# whole run. A failed suite, a tool error or a cover point that is not hit and
# not listed fails the target.
COVERAGE_MIN ?= 90
# Verilator counts a branch for every parameter set of a module, so the
# constant functions of the compensator's products and the FFT's choices on
# parameters have coverage switched off by pragmas in the RTL, each with its
# reason.
COVERAGE_SUITES ?= $(shell awk -F'\t' '!/^[[:space:]]*\#/ && ($$5 ~ /(^|,)LANES=14(,|$$)/ \
	|| $$2 == "bqk_fft") { printf "%s%s", sep, $$1; sep = "," }' dv/tests/suites.tsv)
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_TOOLS = verilator verilator_coverage lcov

coverage: check-file-list
	@for tool in $(COVERAGE_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not installed"; exit 1; }; \
	done
	@test -n "$(COVERAGE_SUITES)" || { echo "error: no suites for coverage"; exit 1; }
	@$(PYTHON) dv/run_suites.py --coverage --build $(COVERAGE_BUILD) \
	  --summary $(COVERAGE_BUILD)/suites.tsv --only $(COVERAGE_SUITES) \
	  -j $(JOBS) --timeout $(SUITE_TIMEOUT); status=$$?; \
	$(PYTHON) dv/coverage_report.py --build $(COVERAGE_BUILD) \
	  --waivers dv/coverage_waivers.tsv --min $(COVERAGE_MIN) || status=1; \
	exit $$status

# FORMAL
# Each harness has its proofs, and its properties also run as concurrent
# assertions in a random simulation of the same harness. The tag harness
# holds the whole top of each build, and takes minutes to read, so it
# has no cover run. Its simulation counts the tags that return instead.
# The compensator's bank select is proved on the unit alone at 8, 64 and 256
# points and through the top of each compensated build at 14 lanes. The LMS
# mode hold is proved on the mode switch alone at 140 lanes, where a hold is
# shortest. The kernel tasks prove the register unit and the tag of each
# VOLTERRA build with the kernel's settings added.
FORMAL_UNITS = out regs tag cdc_tag lms_mode
FORMAL_TASKS_out = prove cover
FORMAL_TASKS_regs = prove cover kernel kernel_cover
FORMAL_TASKS_tag = prove lowcspr kernel kernel_lowcspr
FORMAL_TASKS_cdc_tag = unit unit14 unit140 cover prove lowcspr
FORMAL_TASKS_lms_mode = prove cover
FORMAL_RANDOM_out = bqk_out
FORMAL_RANDOM_regs = bqk_regs
FORMAL_RANDOM_tag = bqk_top
FORMAL_RANDOM_cdc_tag = bqk_top
FORMAL_RANDOM_lms_mode = bqk_lms_mode
FORMAL_SEED ?= 41
FORMAL_BUILD = $(BUILD)/formal
FORMAL_PROOFS = $(foreach unit,$(FORMAL_UNITS),$(foreach task,$(FORMAL_TASKS_$(unit)),formal-$(unit)-$(task)))
FORMAL_SIMS = $(foreach unit,$(FORMAL_UNITS),formal-sim-$(unit))

.PHONY: $(FORMAL_PROOFS) $(FORMAL_SIMS) check-formal-tools

check-formal-tools: check-tools
	@command -v sby > /dev/null || { echo "error: sby is not installed"; exit 1; }
	@test -n '$(value SIM_RUN)' || { echo "error: SIM_RUN is not defined in $(TOOLS_DIR)/tools.mk"; exit 1; }

$(FORMAL_PROOFS): formal-%: check-formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@unit=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	start=$$(date +%s); \
	sby -f -d $(FORMAL_BUILD)/$* dv/formal/bqk_$$unit.sby $$task > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.log; then \
	  echo "formal $$unit $$task passed in $$seconds s"; \
	else \
	  grep -E 'summary|DONE|ERROR' $(FORMAL_BUILD)/$*.log | tail -n 20; \
	  echo "error: formal $$unit $$task did not pass (exit $$status, $$seconds s)"; exit 1; \
	fi

$(FORMAL_SIMS): formal-sim-%: check-formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	$(call SIM_RUN,dv/formal/bqk_$*_sim.f,bqk_$*_formal_tb,$(FORMAL_SEED),$(FORMAL_RANDOM_$*)) \
	  > $(FORMAL_BUILD)/sim-$*.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q 'formal $* testbench: ' $(FORMAL_BUILD)/sim-$*.log; then \
	  grep 'formal $* testbench: ' $(FORMAL_BUILD)/sim-$*.log; \
	  echo "formal simulation $* passed in $$seconds s"; \
	else \
	  tail -n 20 $(FORMAL_BUILD)/sim-$*.log; \
	  echo "error: formal simulation $* failed (exit $$status, $$seconds s)"; exit 1; \
	fi

formal: $(FORMAL_PROOFS) $(FORMAL_SIMS)
	@echo "formal passed: $(FORMAL_UNITS)"

# SYNTHESIS AND LAYOUT
# A build variant sets the file list and the top-level parameters of a build,
# and each target adds LANES.
BUILD_VARIANT ?= 2sps
VARIANT_FILE_LIST_2sps = $(FILE_LIST)
VARIANT_PARAMETERS_2sps =
VARIANT_FILE_LIST_lowcspr = $(LOW_CSPR_FILE_LIST)
VARIANT_PARAMETERS_lowcspr = LOW_CSPR=1
VARIANT_FILE_LIST_2sps_cdc = $(FILE_LIST)
VARIANT_PARAMETERS_2sps_cdc = CDC=1
VARIANT_FILE_LIST_lowcspr_cdc = $(LOW_CSPR_FILE_LIST)
VARIANT_PARAMETERS_lowcspr_cdc = LOW_CSPR=1 CDC=1
VARIANT_FILE_LIST_2sps_volterra = $(FILE_LIST)
VARIANT_PARAMETERS_2sps_volterra = VOLTERRA=1
VARIANT_FILE_LIST_lowcspr_volterra = $(LOW_CSPR_FILE_LIST)
VARIANT_PARAMETERS_lowcspr_volterra = LOW_CSPR=1 VOLTERRA=1
VARIANT_FILE_LIST = $(VARIANT_FILE_LIST_$(BUILD_VARIANT))
VARIANT_PARAMETERS = $(VARIANT_PARAMETERS_$(BUILD_VARIANT))
VARIANT_SOURCES = $(shell grep -v -e '^[[:space:]]*//' -e '^[[:space:]]*$$' $(VARIANT_FILE_LIST) 2> /dev/null)

SYNTH_BUILD = $(BUILD)/synth/$(BUILD_VARIANT)
PNR_BUILD = $(BUILD)/pnr/$(BUILD_VARIANT)
PNR_NETLIST = $(SYNTH_BUILD)/lanes$(PNR_LANES)/$(TOP).v
PNR_NICKNAME = bqk_$(BUILD_VARIANT)_lanes$(PNR_LANES)
PNR_LOGS = $(PNR_BUILD)/logs/asap7/$(PNR_NICKNAME)/base
PNR_REPORTS = $(PNR_BUILD)/reports/asap7/$(PNR_NICKNAME)/base
PNR_RESULTS = $(PNR_BUILD)/results/asap7/$(PNR_NICKNAME)/base

.PHONY: check-variant equiv gatesim

check-variant:
	@test -n "$(VARIANT_FILE_LIST)" || { echo "error: BUILD_VARIANT must be 2sps, lowcspr, 2sps_cdc, lowcspr_cdc, 2sps_volterra or lowcspr_volterra"; exit 1; }
	@test -f $(VARIANT_FILE_LIST) || { echo "error: $(VARIANT_FILE_LIST) is missing"; exit 1; }

# The layout build also keeps the stages of synthesis for the equivalence
# check. The gate-level simulation takes a second build that keeps these
# units as modules, so that the testbench can probe their ports.
CHECK_UNITS = bqk_nco bqk_tap_bank bqk_ffe bqk_lms bqk_cpr bqk_mse bqk_demap bqk_out \
	$(if $(filter CDC=1,$(VARIANT_PARAMETERS)),bqk_cdc)
SYNTH_SETTINGS = UNBUFFERED_RESET=1 SYNTH_TOP=$(TOP) SYNTH_FILE_LIST=$(VARIANT_FILE_LIST) \
	SYNTH_SDC=syn/bqk.sdc SYNTH_OUT=$(@D) SYNTH_THREADS=$(JOBS) \
	SYNTH_LIBS="$(SLOW_LIB_FILES) $(MACRO_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)"

$(SYNTH_BUILD)/lanes%/$(TOP).v: $(VARIANT_SOURCES) syn/bqk.sdc $(TOOLS_DIR)/synth.tcl | check-variant check-tools
	@test -d "$(PLATFORM_DIR)/lib" || { echo "error: no platform at PLATFORM_DIR"; exit 1; }
	@mkdir -p $(@D)
	$(SYNTH_SETTINGS) SYNTH_PARAMETERS="LANES=$* $(VARIANT_PARAMETERS)" \
	$(if $(filter $(PNR_LANES),$*),SYNTH_STAGES=$(@D)/stages) \
	$(if $(filter $(SYNTH_LANES),$*),SYNTH_AIM=$(SYNTH_AIM)) \
	$(SYNTH_RUN) > $(@D)/synth.log 2>&1 || { tail -n 40 $(@D)/synth.log; rm -f $@; exit 1; }

$(SYNTH_BUILD)/units_lanes%/$(TOP).v: $(VARIANT_SOURCES) syn/bqk.sdc $(TOOLS_DIR)/synth.tcl | check-variant check-tools
	@test -d "$(PLATFORM_DIR)/lib" || { echo "error: no platform at PLATFORM_DIR"; exit 1; }
	@mkdir -p $(@D)
	$(SYNTH_SETTINGS) SYNTH_PARAMETERS="LANES=$* $(VARIANT_PARAMETERS)" \
	SYNTH_KEEP_UNITS="$(CHECK_UNITS)" \
	$(SYNTH_RUN) > $(@D)/synth.log 2>&1 || { tail -n 40 $(@D)/synth.log; rm -f $@; exit 1; }

# The netlist is kept when the clock is missed, so that layout can still be
# tried, and the synth target fails on the timing verdict.
synth: $(SYNTH_BUILD)/lanes$(SYNTH_LANES)/$(TOP).v
	@cat $(SYNTH_BUILD)/lanes$(SYNTH_LANES)/summary.txt
	@grep -qx "setup met" $(SYNTH_BUILD)/lanes$(SYNTH_LANES)/summary.txt || \
	  { echo "error: the clock is missed after synthesis"; exit 1; }

# One unit alone, with the parameters given in UNIT_PARAMETERS and the aim of
# the timing build, for the figures of a unit's own timing.
UNIT ?=
UNIT_PARAMETERS ?=
UNIT_BUILD = $(BUILD)/synth/unit/$(UNIT)_$(subst $(space),_,$(subst =,,$(strip $(UNIT_PARAMETERS))))

synth-unit: | check-tools
	@test -n "$(UNIT)" || { echo "error: UNIT must name a module"; exit 1; }
	@test -d "$(PLATFORM_DIR)/lib" || { echo "error: no platform at PLATFORM_DIR"; exit 1; }
	@mkdir -p $(UNIT_BUILD)
	$(SYNTH_SETTINGS) SYNTH_TOP=$(UNIT) SYNTH_OUT=$(UNIT_BUILD) SYNTH_FILE_LIST=$(VARIANT_FILE_LIST) \
	SYNTH_PARAMETERS="$(UNIT_PARAMETERS)" SYNTH_AIM=$(SYNTH_AIM) \
	$(SYNTH_RUN) > $(UNIT_BUILD)/synth.log 2>&1 || { tail -n 40 $(UNIT_BUILD)/synth.log; exit 1; }
	@cat $(UNIT_BUILD)/summary.txt
	@grep -qx "setup met" $(UNIT_BUILD)/summary.txt || \
	  { echo "error: the clock is missed after synthesis"; exit 1; }

pnr: $(PNR_NETLIST) | check-variant
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(PNR_BUILD)) NUM_CORES=$(JOBS) \
	  DESIGN_NAME=$(TOP) BQK_ROOT=$(CURDIR) BQK_LANES=$(PNR_LANES) \
	  BQK_VARIANT=$(BUILD_VARIANT) BQK_FILE_LIST=$(VARIANT_FILE_LIST) \
	  BQK_PARAMETERS="$(VARIANT_PARAMETERS)" \
	  OPENROAD_EXE=$(LAYOUT_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $<)
	$(PYTHON) syn/check_layout.py $(PNR_LOGS) $(PNR_REPORTS)

# NETLIST CHECKS
# These belong to the release and stay out of ci. The equivalence check takes
# the routed netlist of make pnr, and the gate-level simulation a synthesis at
# PNR_LANES with the same settings and the units kept.
EQ_BUILD = $(BUILD)/equiv/$(BUILD_VARIANT)
GATESIM_BUILD = $(BUILD)/gatesim/$(BUILD_VARIANT)
GATESIM_NETLIST = $(SYNTH_BUILD)/units_lanes$(PNR_LANES)/$(TOP).v
# Python module and test of each build. The compensated builds run a bench
# that finds the compensator under its netlist instance name.
GATESIM_TEST_2sps = test_equalizer test_latency
GATESIM_TEST_lowcspr = test_lowcspr test_latency
GATESIM_TEST_2sps_cdc = test_cdc_gate test_unit_bank_and_link
GATESIM_TEST_lowcspr_cdc = test_cdc_gate test_unit_bank_and_link
GATESIM_TEST ?= $(GATESIM_TEST_$(BUILD_VARIANT))
# The netlist has no parameters, so the build's parameters reach the bench
# only through the suite row.
GATESIM_PARAMETERS = $(subst $(space),$(comma),$(strip LANES=$(PNR_LANES) $(VARIANT_PARAMETERS)))
GATESIM_SEED ?= 41
GATESIM_TIMEOUT ?= 3600

# The reference and stages must come from the synthesis that was laid out,
# so the equivalence check never starts a synthesis of its own.
equiv: | check-variant check-tools
	@test -f $(PNR_RESULTS)/6_final.v || { echo "error: no routed netlist, run make pnr first"; exit 1; }
	@test $(PNR_RESULTS)/6_final.v -nt $(PNR_NETLIST) || \
	  { echo "error: the routed netlist is older than synthesis, run make pnr again"; exit 1; }
	EQ_JOBS="$(EQ_JOBS)" EQ_WORK=$(EQ_BUILD) EQ_REFERENCE=$(dir $(PNR_NETLIST))ref.v EQ_STAGES=$(dir $(PNR_NETLIST))stages \
	EQ_SYNTH_NETLIST=$(PNR_NETLIST) EQ_ROUTED_NETLIST=$(PNR_RESULTS)/6_final.v \
	EQ_TOP=$(TOP) EQ_CLOCK=i_clk EQ_WALL_S=$(EQ_WALL_S) EQ_RSS_GB=$(EQ_RSS_GB) EQ_THREADS=$(EQ_THREADS) EQ_MODE=$(EQ_MODE) \
	EQ_LIBS="$(SLOW_LIB_FILES) $(MACRO_LIB_FILES)" EQ_GOLDEN_X=$(EQ_GOLDEN_X) \
	$(EQ_RUN)

# UNIT EQUIVALENCE
# equiv-units proves the PNR_LANES build in parts, for a top too large to be
# proved whole: a synthesis made for the check keeps every unit as a module
# with the ports of the text, each unit is proved against its own text with
# the parameters of its place, the top's glue with the units as boxes, and the
# flat netlist of make pnr against the kept one. Each unit is also synthesized
# alone with the same settings, whose stages guide the proof of its module.
# The FFE's symbol slices, the LMS engine's parts and products and the
# compensator's FFTs, FFT stages, bank and products are kept too, because
# neither the FFE nor the LMS engine as one unit was proved within its budget.
# The flat netlist is needed only by the flat job.
EQ_LOW_CSPR = $(if $(filter LOW_CSPR=1,$(VARIANT_PARAMETERS)),1,0)
EQ_CDC = $(if $(filter CDC=1,$(VARIANT_PARAMETERS)),1,0)
EQ_RLANES = $(if $(filter 1,$(EQ_LOW_CSPR)),$(shell expr 2 \* $(PNR_LANES)),$(PNR_LANES))
EQ_UNITS = bqk_regs bqk_ingress bqk_log bqk_hilbert bqk_field bqk_carrier bqk_nco \
	bqk_tap_bank bqk_ffe bqk_ffe_symbol bqk_cpr bqk_lms bqk_lms_mode bqk_lms_rings \
	bqk_lms_error bqk_lms_power bqk_lms_gradient bqk_lms_guard $(EQ_LMS_PRODUCTS) \
	bqk_mse bqk_demap bqk_out \
	$(if $(filter 1,$(EQ_LOW_CSPR)),bqk_interp bqk_decim) \
	$(if $(filter 1,$(EQ_CDC)),bqk_cdc $(EQ_CDC_PARTS))
# Units whose parameters are derived inside the compensator or the LMS
# engine, or that take several sets of them. Their parameters are read from
# the reference of the top with each as a box, and the script synthesizes
# each set alone. The LMS engine's products are kept in every build, so
# that no multiply is left inside the proof of an LMS part.
EQ_CDC_PARTS = bqk_fft bqk_fft_stage bqk_cdc_bank bqk_cdc_product
EQ_LMS_PRODUCTS = bqk_lms_product bqk_lms_square bqk_lms_complex_product \
	bqk_lms_weighted_sum bqk_lms_guard_moment
EQ_UNITS_BY_PLACE = $(EQ_CDC_PARTS) $(EQ_LMS_PRODUCTS)
# Parameters of the other units as their parents set them. The reconstruction
# runs at twice the lane count in the low-CSPR builds, and the LMS engine's
# error symbols and gradient depth come from bqk_pkg.
EQ_UNIT_PARAMETERS = LANES=$(PNR_LANES)
EQ_UNIT_PARAMETERS_bqk_regs = LANES=$(PNR_LANES) $(VARIANT_PARAMETERS)
EQ_UNIT_PARAMETERS_bqk_log = LANES=$(EQ_RLANES)
EQ_UNIT_PARAMETERS_bqk_hilbert = LANES=$(EQ_RLANES)
EQ_UNIT_PARAMETERS_bqk_field = LANES=$(EQ_RLANES)
EQ_UNIT_PARAMETERS_bqk_carrier = LANES=$(EQ_RLANES)
EQ_UNIT_PARAMETERS_bqk_nco = LANES=$(EQ_RLANES) LOW_CSPR=$(EQ_LOW_CSPR)
EQ_UNIT_PARAMETERS_bqk_tap_bank =
EQ_UNIT_PARAMETERS_bqk_ffe_symbol =
EQ_UNIT_PARAMETERS_bqk_lms_rings = ERRORS=$(shell expr $(PNR_LANES) / 14)
EQ_UNIT_PARAMETERS_bqk_lms_error = ERRORS=$(shell expr $(PNR_LANES) / 14)
EQ_UNIT_PARAMETERS_bqk_lms_gradient = LANES=$(PNR_LANES) DEPTH=11
EQ_UNIT_PARAMETERS_bqk_lms_guard =
eq_unit_parameters = $(strip $(if $(filter undefined,$(origin EQ_UNIT_PARAMETERS_$(1))), \
	$(EQ_UNIT_PARAMETERS),$(EQ_UNIT_PARAMETERS_$(1))))
EQ_HIER_NETLIST = $(SYNTH_BUILD)/hier_lanes$(PNR_LANES)/$(TOP).v
EQ_UNIT_BUILD = $(SYNTH_BUILD)/alone_lanes$(PNR_LANES)
# Only the units to be proved are synthesized alone.
EQ_UNIT_NETLISTS = $(foreach unit,$(filter-out $(EQ_UNITS_BY_PLACE),$(or $(EQ_UNITS_ONLY),$(EQ_UNITS))), \
	$(EQ_UNIT_BUILD)/$(unit)/$(unit).v)
EQ_UNIT_THREADS ?= 2

$(SYNTH_BUILD)/hier_lanes%/$(TOP).v: $(VARIANT_SOURCES) syn/bqk.sdc $(TOOLS_DIR)/synth.tcl | check-variant check-tools
	@test -d "$(PLATFORM_DIR)/lib" || { echo "error: no platform at PLATFORM_DIR"; exit 1; }
	@mkdir -p $(@D)
	$(SYNTH_SETTINGS) SYNTH_PARAMETERS="LANES=$* $(VARIANT_PARAMETERS)" \
	SYNTH_KEEP_UNITS="$(EQ_UNITS)" \
	$(SYNTH_RUN) > $(@D)/synth.log 2>&1 || { tail -n 40 $(@D)/synth.log; rm -f $@; exit 1; }

define eq_unit_rule
$(EQ_UNIT_BUILD)/$(1)/$(1).v: $$(VARIANT_SOURCES) syn/bqk.sdc $$(TOOLS_DIR)/synth.tcl | check-variant check-tools
	@mkdir -p $$(@D)
	$$(SYNTH_SETTINGS) SYNTH_TOP=$(1) SYNTH_THREADS=$$(EQ_UNIT_THREADS) \
	SYNTH_PARAMETERS="$$(call eq_unit_parameters,$(1))" SYNTH_STAGES=$$(@D)/stages \
	$$(SYNTH_RUN) > $$(@D)/synth.log 2>&1 || { tail -n 40 $$(@D)/synth.log; rm -f $$@; exit 1; }
endef
$(foreach unit,$(filter-out $(EQ_UNITS_BY_PLACE),$(EQ_UNITS)),$(eval $(call eq_unit_rule,$(unit))))

.PHONY: equiv-units

equiv-units: $(EQ_HIER_NETLIST) $(EQ_UNIT_NETLISTS) | check-variant check-tools
	@case " $(EQ_UNITS_JOBS) " in *" flat "*) \
	  test -f $(PNR_NETLIST) || { echo "error: $(PNR_NETLIST) is missing, synthesize it first"; exit 1; }; \
	  for source in $(VARIANT_SOURCES); do \
	    test $(PNR_NETLIST) -nt $$source || { echo "error: $(PNR_NETLIST) is older than $$source"; exit 1; }; \
	  done ;; \
	esac
	EQ_WORK=$(EQ_BUILD)/units EQ_TOP=$(TOP) EQ_CLOCK=i_clk EQ_FILE_LIST=$(VARIANT_FILE_LIST) \
	EQ_PARAMETERS="LANES=$(PNR_LANES) $(VARIANT_PARAMETERS)" \
	EQ_UNITS="$(foreach unit,$(EQ_UNITS),$(unit):$(subst $(space),$(comma),$(call eq_unit_parameters,$(unit))))" \
	EQ_UNITS_BY_PLACE="$(filter $(EQ_UNITS_BY_PLACE),$(EQ_UNITS))" $(SYNTH_SETTINGS) \
	EQ_UNIT_HINTS=$(EQ_UNIT_BUILD) EQ_HIER_NETLIST=$(EQ_HIER_NETLIST) EQ_FLAT_NETLIST=$(PNR_NETLIST) \
	EQ_LIBS="$(SLOW_LIB_FILES) $(MACRO_LIB_FILES)" EQ_GOLDEN_X=$(EQ_GOLDEN_X) \
	$(EQ_UNITS_SETTINGS) $(EQ_UNITS_RUN)

gatesim: $(GATESIM_NETLIST) | check-variant check-tools
	@mkdir -p $(GATESIM_BUILD)
	@printf '%s\n' $(addprefix -v ,$(GATESIM_CELL_MODELS)) \
	  $(abspath $<) > $(GATESIM_BUILD)/netlist.f
	@printf 'netlist_%s\t%s\t%s\t%s\t%s\t%s\n' $(PNR_LANES) $(TOP) $(word 1,$(GATESIM_TEST)) \
	  $(abspath $(GATESIM_BUILD))/netlist.f $(GATESIM_PARAMETERS) $(GATESIM_SEED) > $(GATESIM_BUILD)/suites.tsv
	SIM_COCOTB_CMD='$(GATESIM_COCOTB_CMD)' SIM_PARAMETER='$(SIM_PARAMETER)' \
	SIM_ERROR_REGEX='$(SIM_ERROR_REGEX)' SIM_ERROR_TIME_REGEX='$(SIM_ERROR_TIME_REGEX)' \
	SIM_TIME_UNITS_PER_NS='$(SIM_TIME_UNITS_PER_NS)' \
	$(PYTHON) dv/run_suites.py --build $(GATESIM_BUILD)/cocotb \
	  --suites-file $(GATESIM_BUILD)/suites.tsv --no-known-failing \
	  --only netlist_$(PNR_LANES)::$(word 2,$(GATESIM_TEST)) -j 1 --timeout $(GATESIM_TIMEOUT)
	@{ cat $(GATESIM_BUILD)/netlist.f; echo $(abspath rtl/bqk_pkg.sv); echo $(abspath syn/bqk_reset_tb.sv); } \
	  > $(GATESIM_BUILD)/reset.f
	@cd $(GATESIM_BUILD) && $(call GATESIM_RUN,reset.f,bqk_reset_tb) > reset.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^reset check passed' reset.log; then \
	  grep '^reset check passed' reset.log; \
	else \
	  grep -E '^(cycle|ERROR)' reset.log | head -n 12; \
	  echo "error: reset check of the netlist failed (exit $$status)"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)

# OPEN EQUIVALENCE
# equiv-open proves with open tools the units of the kept synthesis that the
# equivalence check left without an answer. Both sides are cut at their
# registers, and each word of next states and outputs is proved alone, by
# enumerating its inputs where they are at most EQ_OPEN_LIMIT and by ABC
# otherwise. It stays out of ci.
EQ_OPEN_UNITS ?= bqk_lms_mode bqk_lms_guard bqk_lms_rings bqk_lms_gradient
EQ_OPEN_ENGINES ?= sim,cec
EQ_OPEN_GROUP_S ?= 300
EQ_OPEN_JOBS ?= 2
EQ_OPEN_LIMIT ?= 28
EQ_OPEN_CHUNK ?= 64
EQ_OPEN_BUILD = $(EQ_BUILD)/open

.PHONY: equiv-open

equiv-open: $(EQ_HIER_NETLIST) | check-variant
	@case "$(BUILD_VARIANT)" in 2sps | 2sps_cdc) ;; \
	  *) echo "error: equiv-open takes the 2-sps builds only"; exit 1 ;; esac
	@mkdir -p $(EQ_OPEN_BUILD)
	@failed=""; \
	$(foreach unit,$(EQ_OPEN_UNITS), \
	  FILE_LIST=$(VARIANT_FILE_LIST) LIBS="$(SLOW_LIB_FILES)" ENGINES=$(EQ_OPEN_ENGINES) \
	  GROUP_SECONDS=$(EQ_OPEN_GROUP_S) JOBS=$(EQ_OPEN_JOBS) LIMIT=$(EQ_OPEN_LIMIT) \
	  CHUNK=$(EQ_OPEN_CHUNK) PYTHON=$(PYTHON) \
	  dv/formal/equiv_lms/run.sh $(unit) $(EQ_HIER_NETLIST) $(EQ_OPEN_BUILD)/$(unit) \
	    $(call eq_unit_parameters,$(unit)) > $(EQ_OPEN_BUILD)/$(unit).log 2>&1 \
	  || failed="$$failed $(unit)"; tail -n 1 $(EQ_OPEN_BUILD)/$(unit).log;) \
	if [ -n "$$failed" ]; then echo "error: open equivalence failed for$$failed"; exit 1; fi; \
	echo "open equivalence passed: $(EQ_OPEN_UNITS)"
