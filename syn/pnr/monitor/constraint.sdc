# Monitor constraints for layout (times in ps)

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against a virtual clock as late as our own tree, as in
# the router and the slice. The monitor's first layout measured its tree at
# 132 to 159 ps.
set tree_latency 145
set_clock_latency $tree_latency [get_clocks clk]
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# Edge ports (APB and interrupts)
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_ports $data_inputs
set_input_delay -min 35 -clock clk_ports $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock clk_ports [all_outputs]
set_output_delay -min 0 -clock clk_ports [all_outputs]

# Ports to the slices
set inner_inputs [get_ports {init_done_i maint_ready_i maint_done_i}]
set inner_outputs [get_ports {cfg_o inject_o maint_valid_o maint_o}]
set_input_delay -max [expr {0.5 * $clock_period}] -clock clk_ports $inner_inputs
set_output_delay -max [expr {0.5 * $clock_period}] -clock clk_ports $inner_outputs

# Events come straight from slice flops
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_ports [get_ports {victim_event_i error_event_i}]

# Reset
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_ports [get_ports rst_ni]
set_input_delay -min 35 -clock clk_ports [get_ports rst_ni]
