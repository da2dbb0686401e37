# CLOCK
set clock_period 2500
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# Every port gets 40% of the period outside the slice at most.
set port_max [expr {0.4 * $clock_period}]

# The neighbours are clocked from the same tree, so no input moves before their clock
# insertion delay. Ports are timed against the ideal clock and the registers behind
# them against the propagated one, so an input's minimum delay is 30% of the period,
# above the largest insertion delay of the layout (669 ps at the slow corner). An
# output needs nothing at least.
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
# The synchronous reset fans out to every register and gets its buffer tree only in
# placement, so it is an ideal net until then. It keeps its port budget and is timed in
# full once buffered, because the timer of the layout ignores this command. The layout
# leaves it untimed until its clock tree step for the same reason.
set_ideal_network [get_ports i_rst_n]
