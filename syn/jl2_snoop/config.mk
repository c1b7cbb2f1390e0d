# ============================================================================
# config.mk : jl2_snoop block of make pnr
# ============================================================================

override JL2_UNIT = snoop

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk

# The 24 tiles in columns of three leave channels of 12 um for the 512-bit
# line ports of both slot RAMs, in columns of four 20 um
export JL2_TILE_COLUMN = 4
