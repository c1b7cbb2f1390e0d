# ============================================================================
# config.mk : jl2_snoop block of make pnr
# ============================================================================

override JL2_UNIT = snoop

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
