# ============================================================================
# path_trace.tcl : start point, depth and cells of a timing path
# ============================================================================
# The pins of a path run from the endpoint back to the clock source. A path
# launched by a flop or macro starts at the pin before the first cell output,
# and the cells after that output give the depth, buffers and inverters
# included. Clocks are ideal before placement, so no clock buffer sits on
# that part.
set clock_sources {}
foreach source [get_property [get_clocks clk] sources] {
  lappend clock_sources [get_full_name $source]
}

proc path_start_depth {pins} {
  global clock_sources
  set reversed [lreverse $pins]
  set first [lindex $reversed 0]
  set launched [expr {[lsearch -exact $clock_sources [get_full_name $first]] >= 0}]
  set start [expr {$launched ? "" : [get_full_name $first]}]
  set previous $first
  set depth 0
  foreach pin $reversed {
    if {![sta::Pin_is_top_level_port $pin] && [get_property $pin direction] == "output"} {
      if {$start == ""} {
        set start [get_full_name $previous]
      } else {
        incr depth
      }
    }
    set previous $pin
  }
  return [list $start $depth]
}

# Cells driving the path, launching flop or macro first
proc path_cells {pins} {
  set cells {}
  foreach pin [lreverse $pins] {
    if {![sta::Pin_is_top_level_port $pin] && [get_property $pin direction] == "output"} {
      set instance [get_cells -of_objects $pin]
      lappend cells "[get_full_name $instance]:[get_property $instance ref_name]"
    }
  }
  return $cells
}
