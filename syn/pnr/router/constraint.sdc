# Router constraints for layout (times in ps)

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against a virtual clock that arrives as late as our own
# tree, because the flops of the other blocks sit behind the same balanced
# tree at the top. Without it every port loses or gains the whole insertion
# delay, which the first router layout measured at 477 to 487 ps. Before
# the tree is built, the real clock gets the same latency as an estimate.
set tree_latency 480
set_clock_latency $tree_latency [get_clocks clk]
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# Agent ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_ports $data_inputs
set_input_delay -min 35 -clock clk_ports $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock clk_ports [all_outputs]
set_output_delay -min 0 -clock clk_ports [all_outputs]

# Ports to the slices
set inner_inputs [get_ports {slice_*_i init_done_i}]
set inner_outputs [get_ports {slice_*_o}]
set_input_delay -max [expr {0.5 * $clock_period}] -clock clk_ports $inner_inputs
set_output_delay -max [expr {0.5 * $clock_period}] -clock clk_ports $inner_outputs

# Ports fed straight from flops on one side
set flop_inputs [get_ports {slice_rdat_pending_i slice_rsp_pending_i slice_snp_pending_i}]
set flop_outputs [get_ports {slice_wdat_o slice_wdat_valid_o slice_srsp_o slice_srsp_valid_o slice_rsp_grant_o slice_snp_grant_o}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_ports $flop_inputs
set_output_delay -max [expr {0.8 * $clock_period}] -clock clk_ports $flop_outputs

# Reset
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_ports [get_ports rst_ni]
set_input_delay -min 35 -clock clk_ports [get_ports rst_ni]
