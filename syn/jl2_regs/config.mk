# ============================================================================
# config.mk : jl2_regs laid out alone by make pnr
# ============================================================================

override JL2_UNIT = regs

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
