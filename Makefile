BUILD ?= build
TOP ?= bqk_top
FILE_LIST ?= rtl/bqk_2sps.f
PYTHON ?= python3
JOBS ?= $(shell nproc)
SUITE_TIMEOUT ?= 900

# Each configuration is a comma-separated list of top-level parameters, and
# LOW_CSPR=1 selects the low-CSPR file list.
LINT_CONFIGS ?= LANES=14 LANES=140
LOW_CSPR_FILE_LIST ?= rtl/bqk_lowcspr.f
SYNTH_LANES ?= 140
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
config_name = $(subst =,-,$(subst $(comma),_,$(1)))
config_words = $(subst $(comma), ,$(1))
config_file_list = $(if $(filter LOW_CSPR=1,$(call config_words,$(1))),$(LOW_CSPR_FILE_LIST),$(FILE_LIST))

.PHONY: ci lint test targets elab mutants formal synth pnr coverage clean check-file-list check-waivers check-tools

ci: lint test elab mutants formal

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
	  --suites-file dv/tests/targets.tsv -j $(JOBS) --timeout $(SUITE_TIMEOUT)

mutants: check-tools
	$(SIM_ENV) $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants \
	  -j $(JOBS) --timeout $(SUITE_TIMEOUT)

# COVERAGE
# Coverage runs the 14-lane suites on Verilator, where the model of the top
# compiles in under two minutes. The 140-lane suites are left out. A failed
# suite or a tool error fails the target, and the totals are held against
# COVERAGE_MIN in percent.
COVERAGE_MIN ?= 90
COVERAGE_SUITES ?= $(shell awk -F'\t' '!/^[[:space:]]*\#/ && $$5 ~ /(^|,)LANES=14(,|$$)/ \
	{ printf "%s%s", sep, $$1; sep = "," }' dv/tests/suites.tsv)
COVERAGE_BUILD = $(BUILD)/coverage

coverage: check-file-list
	@test -n "$(COVERAGE_SUITES)" || { echo "error: no suites for coverage"; exit 1; }
	@$(PYTHON) dv/run_suites.py --coverage --build $(COVERAGE_BUILD) \
	  --summary $(COVERAGE_BUILD)/suites.tsv --only $(COVERAGE_SUITES) \
	  -j $(JOBS) --timeout $(SUITE_TIMEOUT); status=$$?; \
	$(PYTHON) dv/coverage_report.py --build $(COVERAGE_BUILD) \
	  --waivers dv/coverage_waivers.tsv --min $(COVERAGE_MIN) || status=1; \
	exit $$status

# FORMAL
# Each unit has a proof and a cover run, and its properties also run as
# concurrent assertions in a random simulation of the same harness.
FORMAL_UNITS = out regs
FORMAL_TASKS = prove cover
FORMAL_SEED ?= 41
FORMAL_BUILD = $(BUILD)/formal
FORMAL_PROOFS = $(foreach unit,$(FORMAL_UNITS),$(foreach task,$(FORMAL_TASKS),formal-$(unit)-$(task)))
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
	$(call SIM_RUN,dv/formal/bqk_$*_sim.f,bqk_$*_formal_tb,$(FORMAL_SEED),bqk_$*) \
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
$(BUILD)/synth/lanes%/$(TOP).v: check-file-list check-tools
	@test -d "$(PLATFORM_DIR)/lib" || { echo "error: no platform at PLATFORM_DIR"; exit 1; }
	@mkdir -p $(@D)
	UNBUFFERED_RESET=1 SYNTH_TOP=$(TOP) SYNTH_PARAMETERS="LANES=$*" SYNTH_FILE_LIST=$(FILE_LIST) \
	SYNTH_SDC=syn/bqk.sdc SYNTH_OUT=$(@D) SYNTH_THREADS=$(JOBS) \
	SYNTH_LIBS="$(SLOW_LIB_FILES) $(MACRO_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	$(SYNTH_RUN) > $(@D)/synth.log 2>&1 || { tail -n 40 $(@D)/synth.log; rm -f $@; exit 1; }

# The netlist is kept when the clock is missed, so that layout can still be
# tried, and the synth target fails on the timing verdict.
synth: $(BUILD)/synth/lanes$(SYNTH_LANES)/$(TOP).v
	@cat $(BUILD)/synth/lanes$(SYNTH_LANES)/summary.txt
	@grep -qx "setup met" $(BUILD)/synth/lanes$(SYNTH_LANES)/summary.txt || \
	  { echo "error: the clock is missed after synthesis"; exit 1; }

pnr: $(BUILD)/synth/lanes$(PNR_LANES)/$(TOP).v
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(BUILD)/pnr) NUM_CORES=$(JOBS) \
	  DESIGN_NAME=$(TOP) BQK_ROOT=$(CURDIR) BQK_LANES=$(PNR_LANES) \
	  OPENROAD_EXE=$(LAYOUT_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $<)
	$(PYTHON) syn/check_layout.py $(BUILD)/pnr/logs/asap7/bqk_lanes$(PNR_LANES)/base

clean:
	rm -rf $(BUILD)
