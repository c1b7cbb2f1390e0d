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

# The SDC keeps the typical tile hold checks at both corners, which is
# conservative at BC only. The WC hold figures are taken last, with the tile
# hold checks scaled by 1.5 as the SDC scales their setup checks.
set tile_hold_derate 1.5
set tile_lib_cells   [get_lib_cells -quiet */fakeregfile_*]
if {[lsearch -exact $::env(CORNERS) WC] < 0} {
  error "no WC corner in $::env(CORNERS)"
}
set other_corners [lsearch -all -inline -not -exact $::env(CORNERS) WC]

proc corner_figures {corners min_max} {
  global figures
  foreach corner $corners {
    foreach {section command} {ws worst_slack tns total_negative_slack} {
      dict set figures $min_max $section $corner [sta::$command -$min_max -scene $corner]
    }
    set path_end [lindex [find_timing_paths -path_delay $min_max -scene $corner \
      -sort_by_slack -group_path_count 1 -endpoint_path_count 1] 0]
    if {$path_end eq ""} {
      dict set figures $min_max path $corner none
      continue
    }
    set path  [$path_end path]
    set start [[$path start_path] pin]
    dict set figures $min_max path $corner [format "%.1f %s %s" \
      [sta::time_sta_ui [$path_end slack]] [get_full_name $start] [get_full_name [$path pin]]]
  }
}

set figures [dict create]
corner_figures $::env(CORNERS) max
corner_figures $other_corners min
if {[llength $tile_lib_cells] > 0} {
  set_timing_derate -early -cell_check $tile_hold_derate $tile_lib_cells
}
corner_figures WC min

foreach {section min_max key} {
  setup_ws  max ws
  setup_tns max tns
  hold_ws   min ws
  hold_tns  min tns
} {
  puts $out "== $section"
  foreach corner $::env(CORNERS) {
    puts $out [format "%s %.1f" $corner [dict get $figures $min_max $key $corner]]
  }
}

# Worst path of each check with its start and end
puts $out "== worst_paths"
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    puts $out "$corner $min_max [dict get $figures $min_max path $corner]"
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
