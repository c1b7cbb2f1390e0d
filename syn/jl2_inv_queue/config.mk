# ============================================================================
# config.mk : jl2_inv_queue laid out alone by make pnr
# ============================================================================

override JL2_UNIT = inv_queue

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
