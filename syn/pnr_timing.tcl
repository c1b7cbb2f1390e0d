# ============================================================================
# pnr_timing.tcl : routed timing of one layout unit at both corners
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(REPORTS_DIR)/jl2_pnr_timing.rpt
set spef_file   $::env(RESULTS_DIR)/6_final.spef

if {![file exists $spef_file]} {
  error "no extracted parasitics in $spef_file"
}
set_propagated_clock [all_clocks]
read_spef $spef_file

# ============================================================================
# Report
# ============================================================================
set out [open $report_file w]

puts $out "== routed"
puts $out [expr {[design_is_routed] ? "yes" : "no"}]

puts $out "== corners"
puts $out $::env(CORNERS)

foreach {section command min_max} {
  setup_ws  worst_slack          -max
  setup_tns total_negative_slack -max
  hold_ws   worst_slack          -min
  hold_tns  total_negative_slack -min
} {
  puts $out "== $section"
  foreach corner $::env(CORNERS) {
    puts $out [format "%s %.1f" $corner [sta::$command $min_max -scene $corner]]
  }
}

puts $out "== end"
close $out

puts "timing report written to $report_file"
