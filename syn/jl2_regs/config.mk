# ============================================================================
# config.mk : jl2_regs block of make pnr
# ============================================================================

override JL2_UNIT = regs

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
