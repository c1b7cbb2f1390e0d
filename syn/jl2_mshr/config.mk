# ============================================================================
# config.mk : jl2_mshr block of make pnr
# ============================================================================

override JL2_UNIT = mshr

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
