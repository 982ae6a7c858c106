# Clock and port timing of the LLC blocks at the slow corner (times in ps)

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports at the edge of the LLC leave a fifth of the period to the other side
set edge_delay [expr {0.2 * $clock_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay $edge_delay -clock clk $data_inputs
set_output_delay $edge_delay -clock clk [all_outputs]

# A slice, the router and the monitor are synthesized apart. Ports between
# them share the period half and half, where a fifth on each side would give
# each block four fifths of the same cycle. SYN_INNER_PORTS lists these ports
# for the block at hand.
if {[info exists ::env(SYN_INNER_PORTS)]} {
  set inner_delay [expr {0.5 * $clock_period}]
  foreach pattern $::env(SYN_INNER_PORTS) {
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq "input"} {
        set_input_delay $inner_delay -clock clk $port
      } else {
        set_output_delay $inner_delay -clock clk $port
      }
    }
  }
}

# Inner ports that the driving block feeds straight from flops (WDAT and
# SRSP to the slices, the RDAT, RSP and SNP pending bits to the router, the
# RSP and SNP grants to the slices, victim and error events to the monitor)
# get a fifth of the period in the driver and four fifths in the receiver.
# SYN_FLOP_PORTS lists them for the block at hand.
if {[info exists ::env(SYN_FLOP_PORTS)]} {
  foreach pattern $::env(SYN_FLOP_PORTS) {
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq "input"} {
        set_input_delay $edge_delay -clock clk $port
      } else {
        set_output_delay [expr {0.8 * $clock_period}] -clock clk $port
      }
    }
  }
}

# The reset gets its input delay like every port, but its recovery paths are
# left out until the reset tree is built in layout. Before placement the net
# is one unbuffered wire to every flop, so its timing here would be noise.
set_input_delay $edge_delay -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
