# Clock and port timing of the LLC blocks at the slow corner (times in ps)

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]

# A flop on the far side of a port between blocks sits behind the same clock
# tree as ours, so those ports are timed on a virtual clock whose edge is the
# edge at the registers. An output is then charged its real clock-to-output,
# and an input gains nothing for the depth of our own tree.
create_clock -name clk_registers -period $clock_period

# Ports at the edge of the LLC
set edge_delay [expr {0.2 * $clock_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay $edge_delay -clock clk $data_inputs
set_output_delay $edge_delay -clock clk [all_outputs]

# Ports between blocks, budgeted half and half
proc delay_ports {pattern delay} {
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay $delay -clock clk_registers $port
    } else {
      set_output_delay $delay -clock clk_registers $port
    }
  }
}

if {[info exists ::env(SYN_INNER_PORTS)]} {
  foreach pattern $::env(SYN_INNER_PORTS) {
    delay_ports $pattern [expr {0.5 * $clock_period}]
  }
}

# Ports between blocks, split where the driving block's output was measured
# to be ready. The receiver gets that figure as its input delay, and the
# driver the rest of the period as its output delay, so the two add up to
# one period.
if {[info exists ::env(SYN_PORT_FIGURES)]} {
  foreach figure $::env(SYN_PORT_FIGURES) {
    lassign [split $figure =] pattern delay
    delay_ports $pattern $delay
  }
}

# A setup margin on paths that start and end on clk, for the runs that set
# SYN_SETUP_MARGIN. The slice's layout added about 300 ps to its worst path,
# so its synthesis keeps 250 ps between registers. Ports between blocks are
# on clk_registers and keep their splits as they are.
if {[info exists ::env(SYN_SETUP_MARGIN)] && $::env(SYN_SETUP_MARGIN) ne ""} {
  set_clock_uncertainty -setup $::env(SYN_SETUP_MARGIN) -from [get_clocks clk] -to [get_clocks clk]
}

# The reset gets its input delay like every port, but its recovery paths are
# left out until the reset tree is built in layout. Before placement the net
# is one unbuffered wire to every flop, so its timing here would be noise.
set_input_delay $edge_delay -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
