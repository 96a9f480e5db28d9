# layout of one unit of the block, picked by LAYOUT_UNIT with LAYOUT_PARAMS for
# its top-level parameters, at the sizes syn/layouts.txt lists

LAYOUT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

LAYOUT_UNIT   ?= ftb_writeback
LAYOUT_NAME   ?= $(LAYOUT_UNIT)
LAYOUT_PARAMS ?=
LAYOUT_UTIL   ?= 40

export PLATFORM        = asap7
export DESIGN_NAME     = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_NAME)

# sources of the macro build
export VERILOG_FILES = $(addprefix $(LAYOUT_ROOT)/, \
	$(shell grep -h '\.sv$$' $(LAYOUT_ROOT)/rtl/ftb_rtl.f $(LAYOUT_ROOT)/rtl/ftb_macro.f))
export VERILOG_INCLUDE_DIRS = $(LAYOUT_ROOT)/rtl
export VERILOG_DEFINES      = -D FTB_ASAP7_MACROS -D FTB_NO_ASSERT
export VERILOG_TOP_PARAMS   = $(LAYOUT_PARAMS)
export SDC_FILE             = $(LAYOUT_ROOT)/syn/layout.sdc

# arrays over 4,096 bits sit in the platform memories
LAYOUT_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
export SYNTH_BLACKBOXES = $(LAYOUT_MACROS)
export ADDITIONAL_LEFS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# FIFOs of up to 16,384 bits are built from flops, as in synthesis of the whole design
export SYNTH_MEMORY_MAX_BITS = 16384

# timed at the slow corner, checked at both, each corner in a mode of its own
# with its own port clock latency. The flow reads the slow corner alone
# (CORNERS stays unset), and the modes are added after the constraints.
export CORNER                = WC
export LAYOUT_CORNERS        = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(LAYOUT_ROOT)/syn/corner_modes.tcl

# floorplan
export CORE_UTILIZATION  = $(LAYOUT_UTIL)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# the feature store's 128 memories with 2 um halos left channels of one
# horizontal track, which global routing could not pass after slew repair,
# so its memories keep the platform's 10 um halo
ifeq ($(LAYOUT_NAME),feature_store)
export MACRO_PLACE_HALO  = 10 10
endif

# extraction after routing took back up to 31 ps of hold at the fast corner,
# on an output port of the writeback unit, so hold is repaired with 60 ps in hand
export HOLD_SLACK_MARGIN  = 60
export SETUP_SLACK_MARGIN = 0

# hooks: memories onto the M4 tracks, M5 blocked over them, markers and
# figures for the layout check
export POST_MACRO_PLACE_TCL   = $(LAYOUT_ROOT)/syn/macro_snap.tcl
export POST_PDN_TCL           = $(LAYOUT_ROOT)/syn/macro_block.tcl
export POST_DETAIL_ROUTE_TCL  = $(LAYOUT_ROOT)/syn/route_check.tcl
export POST_FINAL_REPORT_TCL  = $(LAYOUT_ROOT)/syn/signoff.tcl
