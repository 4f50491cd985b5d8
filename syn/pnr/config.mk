# =============================================================================
# config.mk : layout of one unit on ASAP7
# =============================================================================

export PLATFORM = asap7

# =============================================================================
# Unit selection
# =============================================================================

PNR_HOME := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

include $(PNR_HOME)/../units.mk

# Each reduced block is past 40,000 cells, so each unit is laid out alone
# behind its flat-port wrapper, with the SDC of its block.
PNR_UNIT ?= fft256

export DESIGN_NAME     = $(SYN_TOP_$(PNR_UNIT))
export DESIGN_NICKNAME = gdc_$(PNR_UNIT)

export SDC_FILE = $(abspath $(PNR_HOME)/../../$(SYN_SDC_$(call syn_block,$(PNR_UNIT))))

# =============================================================================
# Macros and corners
# =============================================================================

MACROS = fakeram7_128x64 \
         fakeram7_256x32 \
         fakeram7_256x256 \
         fakeram7_2048x39 \
         fakeregfile_128x64 \
         fakeregfile_64x64 \
         fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export GDS_ALLOW_EMPTY = fake.*

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = $(or $(ASPECT_RATIO_$(PNR_UNIT)),1)
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(or $(PLACE_DENSITY_$(PNR_UNIT)),0.60)
export MACRO_PLACE_HALO  = 2 2

# The scheduler is placed more loosely. Its hold repair inserts 26,691
# buffers, and at 0.60 the rows beside its input ports were too full for them,
# so one port path missed hold at BC.
PLACE_DENSITY_scheduler = 0.50

# The symbol input holds two 2048x39 macros of 166.6 um height beside only
# 8,000 cells, so a square core at 45 % is too short for them and the core is
# drawn twice as high as it is wide.
ASPECT_RATIO_tx_input = 2

# Hold is over-fixed by 30 ps, because detailed routing later takes up to
# about 22 ps off the register to macro paths at the fast corner. The
# scheduler keeps 20 ps, because its deep clock tree makes the hold chains on
# its input ports long enough that 30 ps breaks setup on the overrun input.
HOLD_MARGIN_scheduler    = 20
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(PNR_UNIT)),30)

# Resets are left unbuffered by synthesis, so the floorplan repair times data
# pins only and the reset input is timed again from placement on.
export PRE_FLOORPLAN_TCL  = $(PNR_HOME)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_HOME)/reset_timed.tcl

# Worst slack of each corner for the sign-off check
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff_report.tcl

# Register-file pins are reached on M4 only
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_pin_access.tcl
