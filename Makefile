BUILD ?= build
TOP ?= bqk_top
FILE_LIST ?= rtl/bqk_2sps.f
PYTHON ?= python3
JOBS ?= $(shell nproc)
SUITE_TIMEOUT ?= 900

# Each configuration is a comma-separated list of top-level parameters.
LINT_CONFIGS ?= LANES=14 LANES=140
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
DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

LINT_WAIVERS := rtl/lint/bqk.vlt
SLANG_WAIVERS := rtl/lint/slang.f
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP)
SLANG_LINT = slang --top $(TOP) -Wextra -Werror -q

comma := ,
config_name = $(subst =,-,$(subst $(comma),_,$(1)))
config_words = $(subst $(comma), ,$(1))

.PHONY: ci lint test elab mutants synth pnr coverage clean check-file-list check-waivers check-tools

ci: lint test elab mutants

# CHECKS
check-file-list:
	@test -f $(FILE_LIST) || { echo "error: $(FILE_LIST) is missing"; exit 1; }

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
	$(VERILATOR_LINT) $(addprefix -G,$(call config_words,$(1))) $(LINT_WAIVERS) -f $(FILE_LIST)
	$(SLANG_LINT) $(addprefix -G ,$(call config_words,$(1))) -f $(SLANG_WAIVERS) -f $(FILE_LIST)

elab-$(call config_name,$(1)): check-file-list check-tools
	@echo "elab $(1)"
	$(call ELAB_RUN,$(TOP),$(call config_words,$(1)),$(FILE_LIST))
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

mutants: check-tools
	$(SIM_ENV) $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants \
	  -j $(JOBS) --timeout $(SUITE_TIMEOUT)

coverage:
	@echo "error: coverage is not yet set up"
	@exit 1

# SYNTHESIS AND LAYOUT
$(BUILD)/synth/lanes%/$(TOP).v: check-file-list check-tools
	@test -d "$(PLATFORM_DIR)/lib" || { echo "error: no platform at PLATFORM_DIR"; exit 1; }
	@mkdir -p $(@D)
	UNBUFFERED_RESET=1 SYNTH_TOP=$(TOP) SYNTH_PARAMETERS="LANES=$*" SYNTH_FILE_LIST=$(FILE_LIST) \
	SYNTH_SDC=syn/bqk.sdc SYNTH_OUT=$(@D) SYNTH_THREADS=$(JOBS) \
	SYNTH_LIBS="$(SLOW_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	$(SYNTH_RUN) > $(@D)/synth.log 2>&1 || { tail -n 40 $(@D)/synth.log; exit 1; }

synth: $(BUILD)/synth/lanes$(SYNTH_LANES)/$(TOP).v
	@cat $(BUILD)/synth/lanes$(SYNTH_LANES)/summary.txt

pnr: $(BUILD)/synth/lanes$(PNR_LANES)/$(TOP).v
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(BUILD)/pnr) NUM_CORES=$(JOBS) \
	  DESIGN_NAME=$(TOP) BQK_ROOT=$(CURDIR) BQK_LANES=$(PNR_LANES) \
	  OPENROAD_EXE=$(LAYOUT_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $<)

clean:
	rm -rf $(BUILD)
