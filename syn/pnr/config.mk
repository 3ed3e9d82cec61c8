# Layout of hb_top, one config for every build (HB_BUILD = small or large8)

HB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HB_BUILD ?= small

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = hb_top
export DESIGN_NICKNAME = hb_top_$(HB_BUILD)

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(HB_ROOT)/build/pnr/$(HB_BUILD)/synth/hb_top.v
export SDC_FILE = $(HB_ROOT)/syn/hb_top.sdc

# Corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Floorplan
# The core follows the cell area, and the 20 um margin leaves room for the power ring
# that the platform's grid puts around it.
export CORE_UTILIZATION = 50
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.60

# Decap cells break rule M1.b of the PDK's DRC deck, so the rows are filled with fill
# cells alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
