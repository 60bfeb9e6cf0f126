# OpenROAD flow setup for the top or one unit

# Design and build
THY_DESIGN ?= thy_top
THY_DEFS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(THY_DESIGN)
export DESIGN_NICKNAME = $(THY_DESIGN)

THY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources, a flat-port wrapper when the design is a unit
export VERILOG_FILES = $(addprefix $(THY_ROOT)/,$(shell grep -v '^\s*\#' $(THY_ROOT)/rtl/thy.f)) \
                       $(wildcard $(THY_ROOT)/syn/pnr/$(THY_DESIGN).sv)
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

# Floorplan, with a lower utilization where a 166.6 um tall table macro
# (fakeram7_2048x39) would not fit the core the unit's area gives
THY_UTILIZATION_thy_coarse_flat = 20
export CORE_UTILIZATION = $(or $(THY_UTILIZATION_$(THY_DESIGN)),40)

# thy_time: a square core tall enough for the table macros held its cells at
# 25 % and spread them over 36,770 um2, and detailed routing then needed
# 13.8 GB. A core twice as tall as it is wide fits the macros at 45 %.
THY_UTILIZATION_thy_time_flat = 45
THY_ASPECT_thy_time_flat = 2
export CORE_ASPECT_RATIO = $(or $(THY_ASPECT_$(THY_DESIGN)),1)
export PLACE_DENSITY = 0.55

# Clock insertion delay assumed at the ports, in ps (see syn/constraints.sdc).
# thy_ref: its 32 library macros spread the clock over a 488 um die, and its
# first clock-tree run put 1,100 to 1,500 ps of insertion delay on the register
# tree; with the ports referenced to the bare clock edge the inputs showed up
# to 1,382 ps of hold violation, more than repair could place buffers for. The
# neighbours that drive and read those ports sit on the same tree, so the ports
# are referenced to 1,200 ps, inside the range that run measured.
THY_IO_LATENCY_thy_ref_flat = 1200
export THY_IO_LATENCY = $(or $(THY_IO_LATENCY_$(THY_DESIGN)),0)
export MACRO_PLACE_HALO = 2 2

# Repair setup 20 ps past zero, because detailed routing moves slack by a few
# picoseconds. Keep the hold margin at 5 ps, because a larger one sends repair
# into its buffer limit (20 % of the instances) on units with many short paths.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 5
