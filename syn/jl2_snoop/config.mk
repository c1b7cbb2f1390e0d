# ============================================================================
# config.mk : jl2_snoop laid out alone by make pnr
# ============================================================================

override JL2_UNIT = snoop

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# In columns of three the 24 tiles leave channels of 12 um for the 512-bit
# line ports of both slot RAMs, in columns of four 20 um. At 40%, with M5
# the top layer, global route had 294 overflows at the column ends.
export JL2_TILE_COLUMN  = 4
export CORE_UTILIZATION = 25
