# ============================================================================
# config.mk : jl2_core_if block of make pnr
# ============================================================================

override JL2_UNIT = core_if

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
