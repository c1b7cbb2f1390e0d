# ============================================================================
# block_model.tcl : Liberty timing model of a block at one corner
# ============================================================================
# Run with CORNERS set to the one corner. With both corners loaded,
# write_timing_model -scene BC wrote the WC delays of the block's cells
# (jl2_regs: clk to irq 226 ps in the BC model, 112 ps in the routed block
# at BC), so each corner is written from a session of its own.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  error "no extracted parasitics in $spef_file"
}
read_spef $spef_file
set_propagated_clock [all_clocks]
set_clock_latency -source 0 [all_clocks]

write_timing_model $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$::env(CORNERS).lib
