# CLOCK
set clock_period 2500
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# The ALU's ports are inside the atomic unit. Its operation comes from the chunk buffer's
# L2 register and, for old, straight from the buffer RAM's read port, whose read delay is
# 218 ps at the slow corner, so these inputs get 300 ps. The response ready comes from
# the response arbiter and keeps the unit's port budget of 40%, as do the outputs.
set port_max  [expr {0.4 * $clock_period}]
set from_buf  300

# The buffer's register and RAM are on the unit's own tree, so an input moves no
# earlier than the smallest insertion plus a flop's clock-to-output, with the figures
# of the slice's layout at the fast corner. The RAM's read is slower than the flop.
set neighbour_insertion 200
set clock_to_output     30
set input_min [expr {$neighbour_insertion + $clock_to_output}]

set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock i_clk -max $from_buf $data_inputs
set_input_delay  -clock i_clk -max $port_max [get_ports i_rsp_ready]
set_input_delay  -clock i_clk -min $input_min $data_inputs
set_output_delay -clock i_clk -max $port_max [all_outputs]
set_output_delay -clock i_clk -min 0 [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The synchronous reset gets its buffer tree only in placement, so it is an ideal net
# in synthesis and keeps its port budget.
set_ideal_network [get_ports i_rst_n]
