# one unit of aw_ptr_top at the layout size; the calling makefile gives
# PNR_UNIT (instance name), PNR_TOP (module), PNR_NETLIST, PNR_MACROS and
# PNR_MACRO_LEFS (the abstracts written by macro_abstract.sh)

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_CONFIG_DIR)constraint.sdc

# corners: setup at WC, hold at BC, both timed in every repair
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PNR_MACRO_LEFS)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# units with more port bits than a die at 40% has pin places around its edge
# (risk pipe 10,081, control 15,436) get a larger die
ifeq ($(DESIGN_NICKNAME),u_risk_pipe)
export CORE_UTILIZATION = 18
endif
ifeq ($(DESIGN_NICKNAME),u_ctrl)
export CORE_UTILIZATION = 11
endif

# timing repair
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 0

# Some input paths of the control unit lose up to 37 ps of hold between the
# last repair, on global routes, and the detailed routes, so its hold repair
# keeps 50 ps in hand.
ifeq ($(DESIGN_NICKNAME),u_ctrl)
export HOLD_SLACK_MARGIN = 50
endif

# per-corner figures after the final report
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)signoff.tcl
