# CLOCK
set clock_period 2500
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# Every port gets 40% of the period outside the slice at most and nothing at least.
set port_max [expr {0.4 * $clock_period}]
set port_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock i_clk -max $port_max $data_inputs
set_input_delay  -clock i_clk -min $port_min $data_inputs
set_output_delay -clock i_clk -max $port_max [all_outputs]
set_output_delay -clock i_clk -min $port_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The synchronous reset fans out to every register and gets its buffer tree only in
# placement, so it is an ideal net until then. It keeps its port budget and is timed in
# full once buffered, because the timer of the layout ignores this command.
set_ideal_network [get_ports i_rst_n]
