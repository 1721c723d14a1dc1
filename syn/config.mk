# OpenROAD flow settings on ASAP7, for the coherent build or one of its units

CSW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(CSW_ROOT)/syn/macros.mk

# A unit is laid out alone by giving its module as DESIGN_NAME and its
# synthesized netlist as the flow's 1_2_yosys.v
export DESIGN_NAME ?= csw_coherent
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

# Sources and constraints
export VERILOG_FILES = $(addprefix $(CSW_ROOT)/,$(shell grep -v '^[+-]' $(CSW_ROOT)/rtl/csw_synth.f))
export VERILOG_INCLUDE_DIRS = $(CSW_ROOT)/rtl/pkg
export SDC_FILE = $(CSW_ROOT)/syn/csw.sdc

# RAM macros
export ADDITIONAL_LEFS = $(foreach macro,$(CSW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CSW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, with the macros in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Pins take every track, because the smaller units have more port bits than
# a die of their logic has places for at every second track. A unit that
# still runs out of places is given a lower utilization.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair
# Hold is repaired with 20 ps to spare, so that it still holds once the
# detailed router has changed the wires.
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0
export POST_CTS_TCL = $(CSW_ROOT)/syn/post_cts.tcl
