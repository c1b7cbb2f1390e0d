# ============================================================================
# config.mk : jl2_victim_buf laid out alone by make pnr
# ============================================================================

override JL2_UNIT = victim_buf

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
