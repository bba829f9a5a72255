# Layout of one coc_top build on ASAP7, on top of the synthesis configuration

include $(COC_ROOT)/syn/config.mk

# Build parameters, as name and value pairs, and the unit laid out
export VERILOG_TOP_PARAMS = $(COC_TOP_PARAMS)
export DESIGN_NAME = $(or $(COC_UNIT),coc_top)

# Floorplan
# The reset synchronizer is two flops, too small for the power grid's
# straps at 5.4 um pitch, so it gets a fixed core instead of a utilization.
ifeq ($(COC_UNIT),coc_rst_sync)
export DIE_AREA = 0 0 16.2 16.2
export CORE_AREA = 2.16 2.16 14.04 14.04
else
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY = 0.60

# Eight engineers share the machine, so the flow keeps to half of it
export NUM_CORES ?= 4
