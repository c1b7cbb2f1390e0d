# ============================================================================
# unit_boundaries.tcl : slow-corner timing of the nets between units
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb

# The SDC is read from the source tree, so a change of its tile derate is
# seen without a new synthesis
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

set corner      WC
set report_file $::env(REPORTS_DIR)/jl2_unit_boundaries.rpt

# rst_n is left out as in syn/synth_timing.tcl. It is a port of jl2_top and
# keeps the budget of one.
set_false_path -from [get_ports rst_n]

# Vertex paths carry their required times only after a full search
sta::worst_slack -max -scene $corner
sta::find_requireds

# ============================================================================
# Report
# ============================================================================
# One line per net of the top level: the net, then the arrival and slack of
# the worst path through its driving cell pin and that pin, or "none" where
# no timed path passes or a port of jl2_top drives the net.
set out [open $report_file w]
puts $out "== corner"
puts $out $corner
puts $out "== clock_period"
puts $out [format "%.1f" [get_property [get_clocks clk] period]]
puts $out "== nets"
foreach net [get_nets *] {
  set name [get_full_name $net]
  if {[string first / $name] >= 0} {
    continue
  }
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  set worst ""
  foreach driver $drivers {
    foreach vertex [$driver vertices] {
      set path [sta::vertex_worst_slack_path $vertex max]
      if {$path eq "NULL" || $path eq ""} {
        continue
      }
      set slack [$path slack]
      if {$slack > 1e20} {
        continue
      }
      if {$worst eq "" || $slack < [lindex $worst 1]} {
        set worst [list [$path arrival] $slack [get_full_name $driver]]
      }
    }
  }
  if {$worst eq ""} {
    puts $out "$name none"
  } else {
    lassign $worst arrival slack driver
    puts $out [format "%s %.1f %.1f %s" $name [sta::time_sta_ui $arrival] \
      [sta::time_sta_ui $slack] $driver]
  }
}
puts $out "== end"
close $out

puts "unit boundary timing written to $report_file"
