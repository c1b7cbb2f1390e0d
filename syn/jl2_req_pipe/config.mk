# ============================================================================
# config.mk : jl2_req_pipe block of make pnr
# ============================================================================

override JL2_UNIT = req_pipe

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk
