# ============================================================================
# pnr_timing.tcl : routed timing of a unit at both corners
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

# Worst path of each check with its start and end
puts $out "== worst_paths"
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    set path_end [lindex [find_timing_paths -path_delay $min_max -scene $corner \
      -sort_by_slack -group_path_count 1 -endpoint_path_count 1] 0]
    if {$path_end eq ""} {
      puts $out "$corner $min_max none"
      continue
    }
    set path  [$path_end path]
    set start [[$path start_path] pin]
    puts $out [format "%s %s %.1f %s %s" $corner $min_max \
      [sta::time_sta_ui [$path_end slack]] [get_full_name $start] [get_full_name [$path pin]]]
  }
}

# Ports reached from a register-file tile through logic alone. The tile
# Liberty is typical, so such an output has the same tile delay at BC.
puts $out "== tile_outputs"
set tiles [get_cells -quiet -filter "ref_name =~ fakeregfile_*" *]
set tile_outputs {}
if {[llength $tiles] > 0} {
  foreach path_end [find_timing_paths -path_delay max -from $tiles -to [all_outputs] \
                      -group_path_count 100000 -endpoint_path_count 1] {
    lappend tile_outputs [get_full_name [[$path_end path] pin]]
  }
}
if {[llength $tile_outputs] == 0} {
  puts $out "none"
}
foreach port [lsort -dictionary -unique $tile_outputs] {
  puts $out $port
}

puts $out "== end"
close $out

puts "timing report written to $report_file"
