# OpenROAD flow setup for the top or one unit

# Design and build
THY_DESIGN ?= thy_top
THY_DEFS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(THY_DESIGN)
export DESIGN_NICKNAME = $(THY_DESIGN)

THY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources from the block's file list (thy_coin_ designs read the coincidence
# processor's and thy_hist_ designs the histogrammer's), with a flat-port
# wrapper when the design is a unit
THY_FILELIST = $(if $(filter thy_coin_%,$(THY_DESIGN)),rtl/thy_coin.f,$(if $(filter thy_hist_%,$(THY_DESIGN)),rtl/thy_hist.f,rtl/thy.f))
export VERILOG_FILES = $(addprefix $(THY_ROOT)/,$(shell grep -v '^\s*\#' $(THY_ROOT)/$(THY_FILELIST))) \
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

# thy_ref: the macro placer put the 32 tiles along the edges of a 488 um core,
# and the clock then reached them hundreds of ps after the registers that write
# them. syn/pnr/thy_ref_macros.tcl places them in a centered array of column
# pairs around pin channels instead, on a core sized for that array.
THY_UTILIZATION_thy_ref_flat = 58
THY_ASPECT_thy_ref_flat = 0.93
THY_MACROS_thy_ref_flat = $(THY_ROOT)/syn/pnr/thy_ref_macros.tcl
export CORE_ASPECT_RATIO = $(or $(THY_ASPECT_$(THY_DESIGN)),1)
export PLACE_DENSITY = 0.55

# Clock insertion delay assumed at the ports, in ps (see syn/constraints.sdc).
# thy_ref: the clock reaches its registers 440 to 730 ps after the edge at BC
# and 610 to 1,000 ps at WC on the macro array, as timed after clock-tree
# synthesis. The units that drive and read its pattern, address, table and
# load links sit on the same tree, so those ports are referenced to a figure
# inside that range. Timed after global routing, the outputs arrived up to
# 175 ps earlier than after placement, and at 800 ps about 860 of them missed
# hold at BC, so the figure is 650 ps.
THY_IO_LATENCY_thy_ref_flat = 650
export THY_IO_LATENCY = $(or $(THY_IO_LATENCY_$(THY_DESIGN)),0)

# Ports of a unit that are the block's own ports, timed at the bare clock edge
# as in the block whatever the figure above. thy_top connects the AXI4 load
# port and the reset straight to thy_ref.
THY_BLOCK_PORTS_thy_ref_flat = s_axi_* rst_n
export THY_BLOCK_PORTS = $(THY_BLOCK_PORTS_$(THY_DESIGN))
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(THY_MACROS_$(THY_DESIGN))

# Clock tree options. thy_ref: the default macro clusters spanned up to 168 um,
# so the leaf nets to the tile clocks alone took 250 ps at BC, and the latency
# balancer then delayed the whole tile tree behind them. Pairs of tiles and a
# buffer every 80 um keep the tile and register trees closer.
THY_CTS_ARGS_thy_ref_flat = -sink_clustering_enable -repair_clock_nets \
  -distance_between_buffers 80 -macro_clustering_size 2 -macro_clustering_max_diameter 60
export CTS_ARGS = $(THY_CTS_ARGS_$(THY_DESIGN))

# Repair setup 20 ps past zero, because detailed routing moves slack by a few
# picoseconds. Keep the hold margin at 5 ps, because a larger one sends repair
# into its buffer limit (20 % of the instances) on units with many short paths.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 5

# thy_ingest and thy_coin_store_flat: detailed routing takes up to 18 ps of
# hold slack from the paths into the write ports of the register-file macros,
# so the repair after global routing works to a 25 ps hold margin
# (syn/pnr/grt_hold_margin.tcl).
THY_GRT_HOLD_MARGIN_thy_ingest_flat = 25
THY_GRT_HOLD_MARGIN_thy_coin_store_flat = 25
export THY_GRT_HOLD_MARGIN = $(THY_GRT_HOLD_MARGIN_$(THY_DESIGN))
export PRE_GLOBAL_ROUTE_TCL = $(if $(THY_GRT_HOLD_MARGIN),$(THY_ROOT)/syn/pnr/grt_hold_margin.tcl)

# Histogrammer units
# thy_hist_in: 549 cells and 465 ports, the 256-bit record stream among them.
# The core that 40 % gives is too short on its edges for the pins, so the
# unit is placed at 15 %.
THY_UTILIZATION_thy_hist_in_flat = 15
