# ============================================================================
# config.mk : jl2_inv_queue block of make pnr
# ============================================================================

override JL2_UNIT = inv_queue

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
