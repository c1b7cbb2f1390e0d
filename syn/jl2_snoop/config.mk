# ============================================================================
# config.mk : jl2_snoop block of make pnr
# ============================================================================

override JL2_UNIT = snoop

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk

# The 24 tiles in columns of three leave channels of 12 um for the 512-bit
# line ports of both slot RAMs, in columns of four 20 um. At 40% global
# route still had 294 overflows, at the ends of the tile columns, after 20
# of its extra passes, so the core is larger.
export JL2_TILE_COLUMN  = 4
export CORE_UTILIZATION = 25
