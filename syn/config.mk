# ============================================================================
# config.mk : OpenROAD flow settings for jl2_top on ASAP7
# ============================================================================
# Read by the stock flow for make synth, and included by the unit configs of
# make pnr (syn/jl2_<unit>/config.mk). JL2_BUILD names the build, JL2_UNIT
# the module taken as top (jl2_<unit>) and JL2_TOP_PARAMS its parameters as
# name/value pairs.

JL2_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
JL2_BUILD      ?= default
JL2_UNIT       ?= top
JL2_TOP_PARAMS ?=

# ============================================================================
# Design
# ============================================================================
export PLATFORM        = asap7
export DESIGN_NAME     = jl2_$(JL2_UNIT)
export DESIGN_NICKNAME = jl2_$(JL2_BUILD)

export VERILOG_FILES        = $(addprefix $(JL2_ROOT)/,$(shell grep -v -e '^+' -e '^\#' -e '^$$' $(JL2_ROOT)/rtl/jl2_rtl.f))
export VERILOG_INCLUDE_DIRS = $(JL2_ROOT)/rtl/include
export VERILOG_TOP_PARAMS   = $(JL2_TOP_PARAMS)
export SDC_FILE             = $(JL2_ROOT)/syn/jl2_top.sdc

# ============================================================================
# Synthesis
# ============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ============================================================================
# Register-file macros
# ============================================================================
JL2_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

JL2_MACRO_LIBS = $(foreach m,$(JL2_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export ADDITIONAL_LEFS = $(foreach m,$(JL2_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(JL2_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# ============================================================================
# Corners
# ============================================================================
# The macro Liberty files hold the typical corner only, so both corners read
# them. jl2_top.sdc scales their late delays for the slow corner.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO   = 2 2

# Pins one track apart. Units with 256-bit data ports (jl2_req_pipe has over
# 5,000 pins) otherwise need a die far larger than their cells.
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# ============================================================================
# Unit layout
# ============================================================================
# make pnr lays out every unit as a design of its own, on every routing
# layer of the platform and with its stock power grid.
ifeq ($(JL2_BUILD),pnr)
export DESIGN_NICKNAME = jl2_$(JL2_UNIT)
export ABC_AREA        = 1

# Hold is repaired 10 ps past zero, because the routed wires differ from
# the global-route estimate that the last repair sees.
export HOLD_SLACK_MARGIN = 10

# The macro placer gives no result for the 32 tiles of jl2_data_ctrl, so the
# tiles are placed in columns by syn/tile_place.tcl instead. Six-tile RAMs
# then fill one column pair each.
export MACRO_PLACEMENT_TCL = $(JL2_ROOT)/syn/tile_place.tcl
export JL2_TILE_COLUMN    ?= 3
endif
