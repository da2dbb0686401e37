# CLOCK
set clock_period 2500
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# The unit's neighbours are the requesters, the slice, APB and the AXI interconnect,
# and each gets 40% of the period outside the unit, as at the slice.
set port_max [expr {0.4 * $clock_period}]

# Inputs move no earlier than the largest clock insertion delay of the neighbours,
# taken as 30% of the period as at the slice.
set input_min  [expr {0.3 * $clock_period}]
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
