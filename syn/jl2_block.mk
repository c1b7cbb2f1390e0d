# ============================================================================
# jl2_block.mk : shared settings of the layout blocks
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# The top's flow finds each block's results under its own nickname
export DESIGN_NICKNAME = jl2_$(JL2_BUILD)_$(DESIGN_NAME)

export ABC_AREA = 1

# ============================================================================
# Abstract
# ============================================================================
# Signals and power stay at M5 and below. The top routes over the block on
# M6 and M7 and connects its M6 stripes to the block's M5 grid.
export PDN_TCL           = $(JL2_ROOT)/syn/jl2_block_pdn.tcl
export MAX_ROUTING_LAYER = M5

# Repair after global route reroutes every net it touches at once. In
# jl2_mshr it spent over 30 minutes in the hold pass (-98 ps setup left at
# the tile write addresses), and in jl2_victim_buf it stopped with GRT-0183.
# Timing is repaired after placement and after the clock tree only.
export SKIP_INCREMENTAL_REPAIR = 1

# ============================================================================
# Tiles
# ============================================================================
# The macro placer ran for over 100 minutes on the 32 tiles of
# jl2_data_ctrl without a result, so every block places its tiles in
# columns of three from syn/tile_place.tcl. Six-tile RAMs then fill one
# column pair each.
export MACRO_PLACEMENT_TCL = $(JL2_ROOT)/syn/tile_place.tcl
export JL2_TILE_COLUMN     = 3
