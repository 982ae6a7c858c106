# Monitor constraints for layout (times in ps)

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]

# Edge ports (APB and interrupts)
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk $data_inputs
set_input_delay -min 35 -clock clk $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# Ports to the slices
set inner_inputs [get_ports {init_done_i maint_ready_i maint_done_i}]
set inner_outputs [get_ports {cfg_o inject_o maint_valid_o maint_o}]
set_input_delay -max [expr {0.5 * $clock_period}] -clock clk $inner_inputs
set_output_delay -max [expr {0.5 * $clock_period}] -clock clk $inner_outputs

# Events come straight from slice flops
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk [get_ports {victim_event_i error_event_i}]

# Reset
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk [get_ports rst_ni]
set_input_delay -min 35 -clock clk [get_ports rst_ni]
