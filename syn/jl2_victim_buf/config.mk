# ============================================================================
# config.mk : jl2_victim_buf block of make pnr
# ============================================================================

override JL2_UNIT = victim_buf

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk

