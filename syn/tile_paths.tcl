# ============================================================================
# tile_paths.tcl : register-file tile paths with and without the derate
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/jl2_tile_paths.rpt
set path_count  [expr {[info exists ::env(JL2_PATH_COUNT)] ? $::env(JL2_PATH_COUNT) : 10}]

set_false_path -from [get_ports rst_n]

set tiles [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*"]
if {[llength $tiles] == 0} {
  error "no register-file tiles in the design"
}
set tile_clock_pins [get_pins -of_objects $tiles -filter "direction == input && is_clock"]
set tile_data_pins  [get_pins -of_objects $tiles -filter "direction == input && !is_clock"]

# Worst setup paths at WC from a tile read and into a tile write, and the
# worst hold paths at BC from a tile read. One line per path: kind, check,
# corner, slack, data arrival, setup or hold time of the end, start and end.
# The worst path of each kind is also printed in full to the log.
proc tile_section {out title} {
  global tile_clock_pins tile_data_pins path_count
  puts $out "== $title"
  foreach {kind min_max scene pins option} [list \
      from_tile max WC $tile_clock_pins -from \
      to_tile   max WC $tile_data_pins  -to \
      from_tile min BC $tile_clock_pins -from] {
    foreach path_end [find_timing_paths -path_delay $min_max -scene $scene $option $pins \
                        -sort_by_slack -group_path_count $path_count -endpoint_path_count 1] {
      set path  [$path_end path]
      set start [get_full_name [[$path start_path] pin]]
      set end   [get_full_name [$path pin]]
      puts $out [format "%s %s %s %.1f %.1f %.1f %s %s" $kind $min_max $scene \
        [sta::time_sta_ui [$path_end slack]] \
        [sta::time_sta_ui [$path_end data_arrival_time]] \
        [sta::time_sta_ui [$path_end margin]] $start $end]
    }
    report_checks -path_delay $min_max -scene $scene $option $pins -format full -digits 1
  }
}

set out [open $report_file w]
tile_section $out derated
unset_timing_derate
tile_section $out typical
puts $out "== end"
close $out

puts "tile paths written to $report_file"
