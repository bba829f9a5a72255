# OpenROAD flow configuration of coc_top on ASAP7

export DESIGN_NAME = coc_top
export DESIGN_NICKNAME = coc
export PLATFORM = asap7

# Sources, taken from the project file list
export VERILOG_FILES = $(filter %.sv,$(subst $${COC_ROOT},$(COC_ROOT),$(shell cat $(COC_ROOT)/rtl/coc.f)))
export VERILOG_INCLUDE_DIRS = $(COC_ROOT)/rtl
export VERILOG_DEFINES = -D COC_USE_MACROS
export SDC_FILE = $(COC_ROOT)/syn/coc_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
# The RAM wrappers pick among every fakeram and fakeregfile of the platform,
# so all of them are offered. The macro models are single-corner and serve
# both corners.
MACRO_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(sort $(wildcard $(MACRO_DIR)/lef/fakeram*.lef $(MACRO_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(MACRO_DIR)/lib/NLDM/fakeram*.lib $(MACRO_DIR)/lib/NLDM/fakeregfile*.lib))
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
