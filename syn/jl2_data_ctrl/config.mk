# ============================================================================
# config.mk : jl2_data_ctrl block of make pnr
# ============================================================================

override JL2_UNIT = data_ctrl

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
