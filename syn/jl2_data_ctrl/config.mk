# ============================================================================
# config.mk : jl2_data_ctrl laid out alone by make pnr
# ============================================================================

override JL2_UNIT = data_ctrl

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Each bank (two rows of four tiles) fills one column pair
export JL2_TILE_COLUMN = 4

# A tile blocks M1 to M4, so the lower layers pass a column of tiles only at
# its ends. The core is sized for 25% and the pins are kept on the top and
# bottom edges, so the wires to them run along the channels. At 40%, with
# pins on every side and M5 the top layer, global route had over 10,000
# overflows.
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS += -exclude left:* -exclude right:*
