# ============================================================================
# config.mk : jl2_victim_buf block of make pnr
# ============================================================================

override JL2_UNIT = victim_buf

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk

# Hold repair after global route stopped the router with GRT-0183 (heap
# underflow during 3D maze routing). Repair after global route is skipped,
# so hold is repaired only after the clock tree.
export SKIP_INCREMENTAL_REPAIR = 1
