# =============================================================================
# config.mk : layout settings for one block on ASAP7
# =============================================================================
# The caller gives DESIGN_NAME, DESIGN_NICKNAME, SYNTH_NETLIST_FILES and
# WORK_HOME, and may change CORE_UTILIZATION and PLACE_DENSITY per block.

CTC_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM         = asap7
export DESIGN_NAME     ?= ctc_timing
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE         = $(CTC_SYN_DIR)/ctc.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The caller gives the fast corner's cell libraries in CTC_FAST_LIBS, copies
# in which every timing group that the slow cell lacks is folded into the
# other groups of its pins, because the timer refuses such a group.
ifeq ($(strip $(CTC_FAST_LIBS)),)
$(error CTC_FAST_LIBS must name the fast corner's cell libraries)
endif

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(CTC_FAST_LIBS) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------
CTC_MACROS = fakeram7_256x256 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach m,$(CTC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(CTC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

# Hold is repaired at both corners with a small margin for the router.
export HOLD_SLACK_MARGIN ?= 5
