# Router constraints for layout (times in ps)

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]

# Agent ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk $data_inputs
set_input_delay -min 35 -clock clk $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# Ports to the slices
set inner_inputs [get_ports {slice_*_i init_done_i}]
set inner_outputs [get_ports {slice_*_o}]
set_input_delay -max [expr {0.5 * $clock_period}] -clock clk $inner_inputs
set_output_delay -max [expr {0.5 * $clock_period}] -clock clk $inner_outputs

# Ports fed straight from flops on one side
set flop_inputs [get_ports {slice_rdat_pending_i slice_rsp_pending_i slice_snp_pending_i}]
set flop_outputs [get_ports {slice_wdat_o slice_wdat_valid_o slice_srsp_o slice_srsp_valid_o slice_rsp_grant_o slice_snp_grant_o}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk $flop_inputs
set_output_delay -max [expr {0.8 * $clock_period}] -clock clk $flop_outputs

# Reset
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk [get_ports rst_ni]
set_input_delay -min 35 -clock clk [get_ports rst_ni]
