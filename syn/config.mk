BQK_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BQK_LANES ?= 14
BQK_VARIANT ?= 2sps
BQK_FILE_LIST ?= rtl/bqk_2sps.f
BQK_PARAMETERS ?=

export DESIGN_NAME = bqk_top
export DESIGN_NICKNAME = bqk_$(BQK_VARIANT)_lanes$(BQK_LANES)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(BQK_ROOT)/,$(shell grep -v -e '^[[:space:]]*//' -e '^[[:space:]]*$$' $(BQK_ROOT)/$(BQK_FILE_LIST)))
export VERILOG_TOP_PARAMS = LANES $(BQK_LANES) $(subst =, ,$(BQK_PARAMETERS))
export SDC_FILE = $(BQK_ROOT)/syn/bqk.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The RAM wrapper maps arrays over 4,096 bits to these register files.
REGFILE_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(REGFILE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
# Hold is repaired to 40 ps before routing, because the fast corner lost
# most of the margin in routing. A margin of 0 left a miss of 2.5 ps, and
# one of 20 ps a miss of 0.4 ps on the compensated low-CSPR top, which kept
# 3 ps at 40 ps.
export HOLD_SLACK_MARGIN = 40
# Setup is repaired to 20 ps, and hold repair keeps that much setup slack.
# Without it hold buffers on APB input paths of the compensated low-CSPR
# top left 11.5 ps of setup after global route and -6.3 ps after routing.
export SETUP_SLACK_MARGIN = 20

# REPORTS
# Slack at each corner and the routing state, for the layout check
export POST_FINAL_REPORT_TCL = $(BQK_ROOT)/syn/layout_reports.tcl
