# Clock and port timing of the LLC block at the slow corner (times in ps)

set clock_period 1739
set port_delay [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay $port_delay -clock clk $data_inputs
set_output_delay $port_delay -clock clk [all_outputs]

# The reset gets its input delay like every port, but its recovery paths are
# left out until the reset tree is built in layout. Before placement the net
# is one unbuffered wire to every flop, so its timing here would be noise.
set_input_delay $port_delay -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
