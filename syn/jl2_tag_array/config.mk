# ============================================================================
# config.mk : jl2_tag_array laid out alone by make pnr
# ============================================================================

override JL2_UNIT = tag_array

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Six tiles and little logic. At 40% the tiles do not fit the die.
export CORE_UTILIZATION = 20

# A tag copy of three tiles stands in one column, which needs a core taller
# than it is wide at this utilization
export CORE_ASPECT_RATIO = 1.5
