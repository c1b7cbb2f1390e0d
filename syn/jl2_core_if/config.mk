# ============================================================================
# config.mk : jl2_core_if laid out alone by make pnr
# ============================================================================

override JL2_UNIT = core_if

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
