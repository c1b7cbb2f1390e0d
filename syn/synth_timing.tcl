# ============================================================================
# synth_timing.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source [file join [file dirname [file normalize [info script]]] path_trace.tcl]

set corner      WC
set path_count  20
set report_file $::env(REPORTS_DIR)/jl2_synth_timing.rpt

# rst_n reaches the reset gate of every flop as one net, which repair_design
# buffers only after placement. Before then its paths are left out, so the
# figures below cover the data paths alone. make pnr times rst_n with the rest.
set_false_path -from [get_ports rst_n]

# ============================================================================
# Report
# ============================================================================
set out [open $report_file w]

puts $out "== corner"
puts $out $corner

puts $out "== clock_period"
puts $out [format "%.1f" [get_property [get_clocks clk] period]]

puts $out "== worst_slack"
puts $out [format "%.1f" [sta::worst_slack -max -scene $corner]]

puts $out "== tns"
puts $out [format "%.1f" [sta::total_negative_slack -max -scene $corner]]

puts $out "== worst_paths"
set path_ends [find_timing_paths -path_delay max -scene $corner -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
foreach path_end $path_ends {
  set pins [[$path_end path] pins]
  lassign [path_start_depth $pins] start depth
  puts $out [format "%.1f %d %s %s" \
    [sta::time_sta_ui [$path_end slack]] $depth $start [get_full_name [lindex $pins 0]]]
}
puts $out "== end"
close $out

puts "timing report written to $report_file"
