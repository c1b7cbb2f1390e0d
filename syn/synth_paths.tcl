# ============================================================================
# synth_paths.tcl : worst endpoints of the synthesized netlist, with cells
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source [file join [file dirname [file normalize [info script]]] path_trace.tcl]

set corner      WC
set path_count  [expr {[info exists ::env(JL2_PATH_COUNT)] ? $::env(JL2_PATH_COUNT) : 3000}]
set report_file $::env(REPORTS_DIR)/jl2_synth_paths.rpt

set_false_path -from [get_ports rst_n]

# ============================================================================
# Report
# ============================================================================
# One line per endpoint: slack, depth, start, end and the cells of the path
# from start to end, each as instance:cell.
set out [open $report_file w]
puts $out "== corner"
puts $out $corner
puts $out "== paths"
set path_ends [find_timing_paths -path_delay max -scene $corner -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
foreach path_end $path_ends {
  set pins [[$path_end path] pins]
  lassign [path_start_depth $pins] start depth
  puts $out [format "%.1f %d %s %s %s" \
    [sta::time_sta_ui [$path_end slack]] $depth $start [get_full_name [lindex $pins 0]] \
    [join [path_cells $pins] ","]]
}
puts $out "== end"
close $out

puts "path list written to $report_file"
