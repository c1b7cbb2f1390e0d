# ============================================================================
# jl2_hn_top.sdc : constraints for jl2_hn_top, 360 MHz
# ============================================================================
# Times are in ps and loads in fF, the ASAP7 library units.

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
set port_driver       BUFx2_ASAP7_75t_R
set port_load         4.0

set data_inputs [all_inputs -no_clocks]

# Port delays are measured from the clock pin of one register, so that once
# the clock tree is built every budget includes its insertion delay, as the
# neighbour's flops sit on the same tree. Before the tree exists the pin has
# an ideal arrival and nothing changes.
set clock_reference [lindex [all_registers -clock_pins] 0]

set_input_delay  -clock clk -max $input_delay_max  -reference_pin $clock_reference $data_inputs
set_input_delay  -clock clk -min $input_delay_min  -reference_pin $clock_reference $data_inputs
set_output_delay -clock clk -max $output_delay_max -reference_pin $clock_reference [all_outputs]
set_output_delay -clock clk -min $output_delay_min -reference_pin $clock_reference [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]
