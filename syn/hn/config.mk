# ============================================================================
# config.mk : OpenROAD flow settings for jl2_hn_top on ASAP7
# ============================================================================
# Read by the stock flow for make hn-synth. JL2_HN_BUILD names the build and
# JL2_HN_TOP_PARAMS gives the top parameters as name/value pairs.

JL2_HN_ROOT       := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
JL2_HN_BUILD      ?= default
JL2_HN_TOP_PARAMS ?=

# ============================================================================
# Design
# ============================================================================
export PLATFORM        = asap7
export DESIGN_NAME     = jl2_hn_top
export DESIGN_NICKNAME = jl2_hn_$(JL2_HN_BUILD)

export VERILOG_FILES        = $(addprefix $(JL2_HN_ROOT)/,$(shell grep -v -e '^+' -e '^\#' -e '^$$' $(JL2_HN_ROOT)/rtl/hn/jl2_hn_rtl.f))
export VERILOG_INCLUDE_DIRS = $(JL2_HN_ROOT)/rtl/hn/include
export VERILOG_TOP_PARAMS   = $(JL2_HN_TOP_PARAMS)
export SDC_FILE             = $(JL2_HN_ROOT)/syn/hn/jl2_hn_top.sdc

# ============================================================================
# Synthesis
# ============================================================================
# FSM extraction is skipped. It finds no state machine in the home, yet on the
# default build it ran for over half an hour without finishing.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc -nofsm
export ADDER_MAP_FILE     =

# ============================================================================
# Macros
# ============================================================================
# The SRAM and register-file macros are those whose models the simulation
# list reads, so the two lists cannot drift apart.
JL2_HN_MACROS = $(basename $(notdir $(shell grep '^rtl/ram/sim/fake' $(JL2_HN_ROOT)/rtl/hn/jl2_hn_sim.f)))

JL2_HN_MACRO_LIBS = $(foreach m,$(JL2_HN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export ADDITIONAL_LEFS = $(foreach m,$(JL2_HN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(JL2_HN_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# ============================================================================
# Corners
# ============================================================================
# The macro Liberty files hold one corner only, so both corners read them.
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
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
