# ============================================================================
# config.mk : jl2_mshr laid out alone by make pnr
# ============================================================================

override JL2_UNIT = mshr

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
