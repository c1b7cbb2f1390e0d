# ============================================================================
# config.mk : jl2_fabric_if block of make pnr
# ============================================================================

override JL2_UNIT = fabric_if

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
