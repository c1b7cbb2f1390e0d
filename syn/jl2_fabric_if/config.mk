# ============================================================================
# config.mk : jl2_fabric_if laid out alone by make pnr
# ============================================================================

override JL2_UNIT = fabric_if

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
