# OpenROAD flow configuration of one unit, chosen by PNR_UNIT and PNR_PARAMS
# (for example PNR_UNIT=otoe_regs PNR_PARAMS="SESSIONS=8 TEMPLATES=256")

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

ifeq ($(strip $(PNR_UNIT)),)
$(error PNR_UNIT is not set)
endif

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Sources and parameters
export VERILOG_FILES        = $(addprefix $(PNR_ROOT)/,$(shell sed -n '/^rtl\//p' $(PNR_ROOT)/rtl/otoe.f))
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl
export VERILOG_DEFINES      = -DOTOE_ASAP7
export VERILOG_TOP_PARAMS   = $(subst =, ,$(PNR_PARAMS))
export SDC_FILE             = $(PNR_ROOT)/syn/pnr/otoe_pnr.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Adders are left to the generic mapping, as in make synth
export ADDER_MAP_FILE =

# RAM macros
# The RAM wrappers instantiate these under OTOE_ASAP7. They have no layout
# view of their own, so their empty GDS is allowed.
PNR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_64x21 \
             fakeram7_64x25 fakeram7_64x28 \
             fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# The macros have one timing view, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair: the flow repairs hold with the slow corner's delays, and
# routing and the fast corner take some of it back (the first otoe_regs run
# ended 22 ps short at BC), so hold is repaired to a 60 ps margin.
export HOLD_SLACK_MARGIN ?= 60

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Slack at each corner and unrouted nets, for make pnr-report
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/signoff.tcl
