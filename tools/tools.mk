# SIMULATOR
# The cocotb library is looked up only when a simulation target runs.
SIM_COCOTB_LIB = $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus)
SIM_COCOTB_CMD = poppy sim --timescale 1ns/1ps -vpi $(SIM_COCOTB_LIB) -f {file_list} --top {toplevel} {parameters} --seed {seed} --two-state=random:{seed} --two-state-module {toplevel}
SIM_PARAMETER = -G{name}={value}
SIM_ERROR_REGEX = ^(ERROR|FATAL): 
SIM_ERROR_TIME_REGEX = ^\s+Time: ([0-9]+)
SIM_TIME_UNITS_PER_NS = 1000

SIM_ENV = SIM_COCOTB_CMD='$(SIM_COCOTB_CMD)' \
	SIM_PARAMETER='$(SIM_PARAMETER)' \
	SIM_ERROR_REGEX='$(SIM_ERROR_REGEX)' \
	SIM_ERROR_TIME_REGEX='$(SIM_ERROR_TIME_REGEX)' \
	SIM_TIME_UNITS_PER_NS='$(SIM_TIME_UNITS_PER_NS)'

# ELABORATION CHECK
# $(call ELAB_RUN,top,NAME=VALUE ...,file list)
# Macro port files (ELAB_MACRO_PORTS) are trusted and their modules stay boxes.
ELAB_BLACKBOX ?=
ELAB_MACRO_PORTS ?=
ELAB_RUN = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(ELAB_MACRO_PORTS)) $(if $(ELAB_MACRO_PORTS),--empty-blackboxes) \
	$(addprefix --blackbox ,$(ELAB_BLACKBOX)) $(addprefix -G,$(2)) -f $(3)

# SYNTHESIS
SYNTH_RUN = gatesyn $(TOOLS_DIR)/synth.tcl

# LAYOUT
LAYOUT_EXE = $(shell command -v laypnr)

# TOOL CHECK
TOOL_COMMANDS = poppy gatesyn laypnr eqcheck

# PLAIN SIMULATION
# $(call SIM_RUN,file list,top,seed,module started from a random state)
SIM_RUN = poppy sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4)

# EQUIVALENCE CHECK
# The proof of the 14-lane synthesis took 30 minutes and 9 GB with the
# stages as hints, and found no answer in 16 GB without them. After the RAM
# wrapper gained its per-group address copies, one thread found no answer
# in 60 minutes.
EQ_WALL_S ?= 7200
EQ_RSS_GB ?= 12
EQ_THREADS ?= 4
EQ_MODE ?= replace
# Jobs of make equiv: layout, synthesis or both
EQ_JOBS ?= layout synthesis
# Hints of equiv-synth, the stages of its synthesis unless a trimmed copy
# is named
EQ_HINTS_DIR ?=
# The reference reads x past the end of a few arrays and memories, which the
# netlist may give any value.
EQ_GOLDEN_X = dont_care
EQ_RUN = $(TOOLS_DIR)/eqcheck.sh

# equiv-synth proves the synthesis at PNR_LANES against its reference without
# a layout, for example after make $(SYNTH_BUILD)/lanes14/bqk_top.v. It keeps
# make's default goal, because this file is read before the first target.
EQ_SAVED_GOAL := $(.DEFAULT_GOAL)
.PHONY: equiv-synth
equiv-synth: | check-variant check-tools
	@test -f $(PNR_NETLIST) || { echo "error: $(PNR_NETLIST) is missing, synthesize it first"; exit 1; }
	EQ_JOBS=synthesis EQ_WORK=$(EQ_BUILD) EQ_REFERENCE=$(dir $(PNR_NETLIST))ref.v \
	EQ_STAGES=$(or $(EQ_HINTS_DIR),$(dir $(PNR_NETLIST))stages) EQ_SYNTH_NETLIST=$(PNR_NETLIST) \
	EQ_TOP=$(TOP) EQ_CLOCK=i_clk EQ_WALL_S=$(EQ_WALL_S) EQ_RSS_GB=$(EQ_RSS_GB) EQ_THREADS=$(EQ_THREADS) EQ_MODE=$(EQ_MODE) \
	EQ_LIBS="$(SLOW_LIB_FILES) $(MACRO_LIB_FILES)" EQ_GOLDEN_X=$(EQ_GOLDEN_X) \
	$(EQ_RUN)
.DEFAULT_GOAL := $(EQ_SAVED_GOAL)

# EQUIVALENCE BY UNITS
# Budgets of each unit's job and of the job of the flat netlist in
# equiv-units, which runs EQ_UNIT_PARALLEL unit jobs at once. EQ_UNITS_JOBS
# picks among units, glue and flat, and EQ_UNITS_ONLY names the units to prove
# again.
EQ_UNIT_WALL_S ?= 1800
EQ_UNIT_RSS_GB ?= 3
EQ_UNIT_PARALLEL ?= 2
EQ_FLAT_RSS_GB ?= 10
EQ_UNITS_JOBS ?= units glue flat
EQ_UNITS_ONLY ?=
EQ_UNITS_SETTINGS = EQ_UNIT_WALL_S=$(EQ_UNIT_WALL_S) EQ_UNIT_RSS_GB=$(EQ_UNIT_RSS_GB) \
	EQ_UNIT_THREADS=$(EQ_UNIT_THREADS) EQ_UNIT_PARALLEL=$(EQ_UNIT_PARALLEL) \
	EQ_WALL_S=$(EQ_WALL_S) EQ_RSS_GB=$(EQ_FLAT_RSS_GB) EQ_THREADS=$(EQ_THREADS) \
	EQ_UNITS_JOBS="$(EQ_UNITS_JOBS)" EQ_UNITS_ONLY="$(EQ_UNITS_ONLY)" EQ_UNIT_SYNTH="$(SYNTH_RUN)"
EQ_UNITS_RUN = $(TOOLS_DIR)/eqcheck_units.sh

# GATE-LEVEL SIMULATION
GATESIM_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
# The netlist has no parameters, so the command passes none, and the bench
# reads the build's parameters from the suite row.
GATESIM_COCOTB_CMD = poppy sim --timescale 1ns/1ps -nospecify -vpi $(SIM_COCOTB_LIB) -f {file_list} --top {toplevel} --seed {seed} --two-state=random:{seed} --two-state-module {toplevel}
# $(call GATESIM_RUN,file list,top); the netlist starts from unknown values
GATESIM_RUN = poppy sim --timescale 1ps/1ps -nospecify -f $(1) --top $(2) --seed 1
