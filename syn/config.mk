# ============================================================================
# config.mk : OpenROAD flow settings for jl2_top on ASAP7
# ============================================================================
# Read by the stock flow for make synth and make pnr, and included by the
# block configs of make pnr (syn/jl2_<unit>/config.mk). JL2_BUILD names the
# build, JL2_UNIT the module synthesized as top (jl2_<unit>) and
# JL2_TOP_PARAMS the top parameters as name/value pairs.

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
# The macro Liberty files hold one corner only, so both corners read them.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Hierarchical layout
# ============================================================================
# make pnr builds jl2_top (JL2_BUILD=pnr) with each unit hardened first as
# a block from its own config and then placed as a macro.
ifeq ($(JL2_BUILD)-$(JL2_UNIT),pnr-top)
export BLOCKS = jl2_core_if jl2_req_pipe jl2_tag_array jl2_data_ctrl \
                jl2_mshr jl2_victim_buf jl2_snoop jl2_inv_queue \
                jl2_fabric_if jl2_regs

# Written by make pnr from the RTL, with the units as black boxes
export VERILOG_FILES = $(WORK_HOME)/jl2_top_shell.v

JL2_BLOCK_DIR = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/base
JL2_BLOCK_LIB = $(call JL2_BLOCK_DIR,$(1))/$(1)_$(2).lib

# Each block writes one model per corner (<block>_WC.lib, <block>_BC.lib),
# but the flow adds only <block>_typ.lib, which is never written. The list
# is overridden to keep that file out, and each corner reads its own model,
# so hold between blocks is timed on the BC models.
override export ADDITIONAL_LIBS = $(JL2_MACRO_LIBS) \
  $(foreach b,$(BLOCKS),$(call JL2_BLOCK_LIB,$(b),WC))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(JL2_MACRO_LIBS) \
  $(foreach b,$(BLOCKS),$(call JL2_BLOCK_LIB,$(b),WC))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(JL2_MACRO_LIBS) \
  $(foreach b,$(BLOCKS),$(call JL2_BLOCK_LIB,$(b),BC))

# Channels between the blocks for the nets that join them
export MACRO_PLACE_HALO = 10 10

# Models come with the abstract LEF, which the flow's block rule makes
$(foreach b,$(BLOCKS),$(foreach c,WC BC,$(eval \
  $(call JL2_BLOCK_LIB,$(b),$(c)): $(call JL2_BLOCK_DIR,$(b))/$(b).lef ; \
    @test -f $$$$@ || { echo "no block model $$$$@"; exit 1; })))
endif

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
