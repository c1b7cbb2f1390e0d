# ============================================================================
# config.mk : jl2_req_pipe laid out alone by make pnr
# ============================================================================

override JL2_UNIT = req_pipe

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
