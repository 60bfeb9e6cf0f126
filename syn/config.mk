# OpenROAD flow setup for thy_top

export PLATFORM = asap7
export DESIGN_NAME = thy_top
export DESIGN_NICKNAME = thy_top

THY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources and build macros
THY_DEFS ?=
export VERILOG_FILES = $(addprefix $(THY_ROOT)/,$(shell grep -v '^\s*\#' $(THY_ROOT)/rtl/thy.f))
export VERILOG_DEFINES = $(addprefix -D,$(THY_DEFS))
export SDC_FILE = $(THY_ROOT)/syn/constraints.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Library and table macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
