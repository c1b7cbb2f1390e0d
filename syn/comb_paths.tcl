# ============================================================================
# comb_paths.tcl : input to output paths of a synthesized unit
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner      WC
set report_file $::env(REPORTS_DIR)/jl2_comb_paths.rpt

proc bus_name {name} {
  regsub {\[[0-9]+\]$} $name "" bus
  return $bus
}

# Output ports reached from each input through logic alone
set output_names {}
foreach port [all_outputs] {
  dict set output_names [get_full_name $port] 1
}
set pairs {}
foreach port [all_inputs -no_clocks] {
  set start [get_full_name $port]
  foreach pin [get_fanout -from $port -endpoints_only -flat] {
    set end [get_full_name $pin]
    if {[dict exists $output_names $end]} {
      dict lappend pairs "[bus_name $start] [bus_name $end]" [list $start $end]
    }
  }
}

# Register-file outputs
set tiles [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*"]
set tile_outputs {}
if {[llength $tiles] > 0} {
  foreach pin [get_fanout -from [get_pins -of_objects $tiles -filter "direction == output"] \
                 -endpoints_only -flat] {
    set name [get_full_name $pin]
    if {[dict exists $output_names $name]} {
      dict set tile_outputs [bus_name $name] 1
    }
  }
}

# ============================================================================
# Report
# ============================================================================
# One line per pair of buses: start, its bits on such paths, end, its bits,
# then the longest logic delay and the slack of that path against both
# port budgets. The delay runs from the input port, after the input delay.
set out [open $report_file w]
puts $out "== corner"
puts $out $corner
puts $out "== paths"
if {[dict size $pairs] == 0} {
  puts $out "none"
}
foreach key [lsort -dictionary [dict keys $pairs]] {
  lassign $key start_bus end_bus
  set starts {}
  set ends {}
  foreach pair [dict get $pairs $key] {
    dict set starts [lindex $pair 0] 1
    dict set ends [lindex $pair 1] 1
  }
  set path_end [lindex [find_timing_paths -path_delay max -scene $corner \
    -from [get_ports [dict keys $starts]] -to [get_ports [dict keys $ends]] \
    -group_path_count 1 -endpoint_path_count 1] 0]
  if {$path_end eq ""} {
    error "no timed path from $start_bus to $end_bus"
  }
  set path [$path_end path]
  set delay [expr {[$path arrival] - [[$path start_path] arrival]}]
  puts $out [format "%s %d %s %d %.1f %.1f" $start_bus [dict size $starts] \
    $end_bus [dict size $ends] [sta::time_sta_ui $delay] [sta::time_sta_ui [$path_end slack]]]
}
puts $out "== tile_outputs"
if {[dict size $tile_outputs] == 0} {
  puts $out "none"
}
foreach bus [lsort -dictionary [dict keys $tile_outputs]] {
  puts $out $bus
}
puts $out "== end"
close $out

puts "input to output paths written to $report_file"
