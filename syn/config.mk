# Layout of the receive engine on ASAP7

CK_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(CK_SYN_DIR)/macros.mk

CK_BUILD ?= small
CK_TOP ?= ck_ofdm_rx

export PLATFORM = asap7
export DESIGN_NAME = $(CK_TOP)
export DESIGN_NICKNAME = $(CK_TOP)_$(CK_BUILD)

# Take the synthesized netlist and its constraints
export SYNTH_NETLIST_FILES = $(CK_NETLIST)
export SDC_FILE = $(CK_SYN_DIR)/ck_ofdm_rx.sdc

# Time both corners, macros included
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(foreach macro,$(CK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core from the netlist area
# A unit laid out alone gets a sparse core, because its ports far outnumber
# the pin positions on the edge of a core at the receiver's density. The
# framer has few cells behind its ports (6,652 pins on 2,429 cells in the
# large build, 6,364 pins in the small one), which need a die perimeter of
# about 320 um, so its core is sized for its pins instead.
ifeq ($(CK_TOP),ck_ofdm_rx)
export CORE_UTILIZATION = 50
else ifeq ($(CK_TOP),ck_framer)
export CORE_UTILIZATION = 3
else
export CORE_UTILIZATION = 20
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Leave hold a margin for extraction
# Hold repair aims at the global-route estimate, which misses some of the
# extracted fast-corner delay at the RAM macros' pins: up to 2 ps in a unit
# alone, and more in the whole receiver, whose wires to the RAMs are longer.
ifeq ($(CK_TOP),ck_ofdm_rx)
export HOLD_SLACK_MARGIN = 30
else
export HOLD_SLACK_MARGIN = 15
endif

# Share the machine with other jobs
export NUM_CORES ?= 3

# Keep the macros apart from the rows
export MACRO_PLACE_HALO = 2 2

# Place the receiver's macros by hand, pins facing open rows
# Rows stop 4 um short of each macro's sides, which leaves the M4 pins room to
# turn onto M3 and M5 before the first cells. The macros stand against the
# west and east core edges, so the ports go on the north and south edges.
ifeq ($(CK_TOP),ck_ofdm_rx)
export MACRO_PLACEMENT_TCL = $(CK_SYN_DIR)/macro_place.tcl
export MACRO_ROWS_HALO_X = 4
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
endif

# Block M5 along the pins of a unit's placed macros
# A unit's ports take every track of the core edge, because a wide unit has
# more ports than every second track gives.
ifneq ($(CK_TOP),ck_ofdm_rx)
export POST_MACRO_PLACE_TCL = $(CK_SYN_DIR)/macro_keepout.tcl
export MACRO_ROWS_HALO_X = 4
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The RAM macros are abstracts with no layout of their own, so their cells stay empty in the GDS.
export GDS_ALLOW_EMPTY = fake.*
