# ============================================================================
# config.mk : jl2_data_ctrl block of make pnr
# ============================================================================

override JL2_UNIT = data_ctrl

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk

# Each bank (two rows of four tiles) fills one column pair
export JL2_TILE_COLUMN = 4
