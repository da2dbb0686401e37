# CLOCK
set clock_period 2500
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# Every port gets 40% of the period outside the slice at most.
set port_max [expr {0.4 * $clock_period}]

# The ports are timed against the ideal clock edge and the registers behind them
# against the propagated tree. A neighbour on the same tree launches no earlier than
# its own insertion delay plus a clock-to-output delay, so an input's minimum delay
# may be no larger than the smallest insertion a neighbour can have. The layout reads
# these constraints once for both corners, so the value is taken at the fast corner,
# where the tree is fastest, and is pessimistic at the slow one. The layout bounds
# the tree's skew, and its smallest insertion, which make pnr reports per corner,
# lies well above the neighbour's figure. The fastest flop of the
# library gives 32 ps at the fast corner. pnr/check.py fails a layout whose smallest
# insertion lies below the neighbour's figure here.
set neighbour_insertion 200
set clock_to_output     30
set input_min  [expr {$neighbour_insertion + $clock_to_output}]

# An output is held at least until the slice's own insertion and clock-to-output have
# passed, which the layout reports per corner.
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
