# ============================================================================
# jl2_top.sdc : constraints for jl2_top and its units, 360 MHz
# ============================================================================
# Times are in ps and loads in fF, the ASAP7 library units. No design is
# named, so the same file serves jl2_top and every unit laid out on its own.

# ============================================================================
# Clock
# ============================================================================
set clk_period 2778

create_clock -name clk -period $clk_period [get_ports clk]

# ============================================================================
# Port budgets
# ============================================================================
# Every neighbour launches and captures on flops at the port, with 30% of the
# cycle for its logic and wire. The minimum input delay is the clock to Q of
# such a flop, the minimum output delay is its hold time, given negative.
set input_delay_max   833
set input_delay_min    40
set output_delay_max  833
set output_delay_min  -20
set tile_hold_margin  120
set apply_grant_share 400
set port_driver       BUFx2_ASAP7_75t_R
set port_load         4.0

set data_inputs [all_inputs -no_clocks]

# Port delays are measured from the clock pin of one register of the design.
# A neighbour's flops sit on the same clock tree, so once the tree is built
# every port budget includes its insertion delay at every corner. Referenced
# to the ideal clock instead, every input fails hold by the whole insertion
# delay (57 ps at BC, 114 ps at WC in jl2_fabric_if) and every output check
# is short of it in setup. Before the tree exists the reference pin has an
# ideal arrival and nothing changes.
set clock_reference [lindex [all_registers -clock_pins] 0]

set_input_delay  -clock clk -max $input_delay_max  -reference_pin $clock_reference $data_inputs
set_input_delay  -clock clk -min $input_delay_min  -reference_pin $clock_reference $data_inputs
set_output_delay -clock clk -max $output_delay_max -reference_pin $clock_reference [all_outputs]
set_output_delay -clock clk -min $output_delay_min -reference_pin $clock_reference [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]

# ============================================================================
# Register-file outputs
# ============================================================================
# The tile Liberty has one corner, so an output reached from a tile through
# logic alone is hold-checked at BC with the slow 218 ps clock to data. The
# platform's cells are about twice as fast at BC (DFFHQNx1 clock to QN 78 ps
# at WC, 39 ps at BC), so such a tile can be 113 ps faster there than its
# model. Those outputs must hold 120 ps longer than the others.
set tiles [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*"]
if {[llength $tiles] > 0} {
  set output_names {}
  foreach port [all_outputs] {
    dict set output_names [get_full_name $port] 1
  }
  set tile_outputs {}
  foreach pin [get_fanout -from [get_pins -of_objects $tiles -filter "direction == output"] \
                 -endpoints_only -flat] {
    set name [get_full_name $pin]
    if {[dict exists $output_names $name]} {
      lappend tile_outputs [get_ports $name]
    }
  }
  if {[llength $tile_outputs] > 0} {
    set_output_delay -clock clk -min [expr {$output_delay_min - $tile_hold_margin}] \
      -reference_pin $clock_reference $tile_outputs
  }
}

# ============================================================================
# Paths through a unit
# ============================================================================
# jl2_req_pipe grants the head of jl2_inv_queue in the cycle that its inputs
# from jl2_mshr, jl2_core_if and jl2_data_ctrl arrive, so the grant cannot
# meet two port budgets. jl2_inv_queue takes it through a few gates into its
# flops, so its share of the cycle is cut to 400 ps and jl2_req_pipe gets
# the rest.
switch -- [current_design] {
  jl2_req_pipe {
    set_output_delay -clock clk -max $apply_grant_share \
      -reference_pin $clock_reference [get_ports iq_apply_grant]
  }
  jl2_inv_queue {
    set_input_delay -clock clk -max [expr {$clk_period - $apply_grant_share}] \
      -reference_pin $clock_reference [get_ports iq_apply_grant]
  }
}
