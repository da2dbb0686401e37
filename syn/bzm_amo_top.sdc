# CLOCK
set clock_period 2500
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# The unit's neighbours are the requesters, the slice, APB and the AXI interconnect,
# and each gets 40% of the period outside the unit, as at the slice.
set port_max [expr {0.4 * $clock_period}]

# A neighbour on the same tree launches no earlier than its own insertion delay plus a
# clock-to-output delay. The unit has not been laid out, so both figures are taken
# from the slice's layout at the fast corner, as in the slice's constraints.
set neighbour_insertion 200
set clock_to_output     30
set input_min  [expr {$neighbour_insertion + $clock_to_output}]
set output_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock i_clk -max $port_max $data_inputs
set_input_delay  -clock i_clk -min $input_min $data_inputs
set_output_delay -clock i_clk -max $port_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The synchronous reset gets its buffer tree only in placement, so it is an ideal net
# in synthesis and keeps its port budget.
set_ideal_network [get_ports i_rst_n]
