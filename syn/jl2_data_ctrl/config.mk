# ============================================================================
# config.mk : jl2_data_ctrl block of make pnr
# ============================================================================

override JL2_UNIT = data_ctrl

include $(dir $(lastword $(MAKEFILE_LIST)))../jl2_block.mk

# Each bank (two rows of four tiles) fills one column pair
export JL2_TILE_COLUMN = 4

# A tile blocks M1 to M4, so with the block held to M5 a column of tiles is
# a wall for horizontal wires, which pass only at its ends. At 40% with
# pins on every side global route had over 10,000 horizontal overflows
# across the four tile pairs. The core is larger, and the pins are kept on
# the top and bottom edges, along the channels.
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS += -exclude left:* -exclude right:*
