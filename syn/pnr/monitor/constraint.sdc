# Monitor constraints for layout (times in ps)

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against the clock as it reaches our own flops, at each
# corner, because the flops on the far side of a port sit behind the same
# balanced tree at the top. The first flop by name stands for all of them.
# Macros are left out, since the tree reaches them at another depth.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {![string match fake* [get_property $cell ref_name]]} {
    lappend flop_clock_pins [list [get_full_name $pin] $pin]
  }
}
set reference [lindex [lsort -index 0 $flop_clock_pins] 0 1]
set port_clock [list -clock clk -reference_pin $reference]

# Edge ports (APB and interrupts)
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock $data_inputs
set_input_delay -min 35 {*}$port_clock $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] {*}$port_clock [all_outputs]
set_output_delay -min 0 {*}$port_clock [all_outputs]

# Ports to the slices
set inner_inputs [get_ports {init_done_i maint_ready_i maint_done_i}]
set inner_outputs [get_ports {cfg_o inject_o maint_valid_o maint_o}]
set_input_delay -max [expr {0.5 * $clock_period}] {*}$port_clock $inner_inputs
set_output_delay -max [expr {0.5 * $clock_period}] {*}$port_clock $inner_outputs

# Events come straight from slice flops
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock [get_ports {victim_event_i error_event_i}]

# Reset
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock [get_ports rst_ni]
set_input_delay -min 35 {*}$port_clock [get_ports rst_ni]
