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
# The reference reads x past the end of a few arrays and memories, which the
# netlist may give any value.
EQ_GOLDEN_X = dont_care
EQ_RUN = $(TOOLS_DIR)/eqcheck.sh

# GATE-LEVEL SIMULATION
GATESIM_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
GATESIM_COCOTB_CMD = poppy sim --timescale 1ns/1ps -nospecify -vpi $(SIM_COCOTB_LIB) -f {file_list} --top {toplevel} --seed {seed} --two-state=random:{seed} --two-state-module {toplevel}
# $(call GATESIM_RUN,file list,top); the netlist starts from unknown values
GATESIM_RUN = poppy sim --timescale 1ps/1ps -nospecify -f $(1) --top $(2) --seed 1
