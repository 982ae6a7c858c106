# Router constraints for layout (times in ps)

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

# Agent ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock $data_inputs
set_input_delay -min 35 {*}$port_clock $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] {*}$port_clock [all_outputs]
set_output_delay -min 0 {*}$port_clock [all_outputs]

# Ports to the slices
set inner_inputs [get_ports {slice_*_i init_done_i}]
set inner_outputs [get_ports {slice_*_o}]
set_input_delay -max [expr {0.5 * $clock_period}] {*}$port_clock $inner_inputs
set_output_delay -max [expr {0.5 * $clock_period}] {*}$port_clock $inner_outputs

# Ports fed straight from flops on one side
set flop_inputs [get_ports {slice_rdat_pending_i slice_rsp_pending_i slice_snp_pending_i}]
set flop_outputs [get_ports {slice_wdat_o slice_wdat_valid_o slice_srsp_o slice_srsp_valid_o slice_rsp_grant_o slice_snp_grant_o}]
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock $flop_inputs
set_output_delay -max [expr {0.8 * $clock_period}] {*}$port_clock $flop_outputs

# Reset
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock [get_ports rst_ni]
set_input_delay -min 35 {*}$port_clock [get_ports rst_ni]
