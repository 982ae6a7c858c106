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

# Ports between blocks (syn/synth.mk). A port that leaves or enters one of
# our registers gets that register's own time. A port with logic on our side
# gets the rest of the period, once the route and the register on the far
# side have taken theirs. A ready that the far side ties high arrives at 0.
proc inner_ports {name} {
  set ports {}
  if {[info exists ::env($name)]} {
    foreach pattern $::env($name) {
      lappend ports {*}[get_ports -quiet $pattern]
    }
  }
  return $ports
}

proc port_delay {port delay} {
  if {[get_property $port direction] eq "input"} {
    set_input_delay $delay -clock clk_registers $port
  } else {
    set_output_delay $delay -clock clk_registers $port
  }
}

set registered_ports [inner_ports SYN_REGISTERED_PORTS]
set logic_ports [inner_ports SYN_LOGIC_PORTS]
set tied_ports [inner_ports SYN_TIED_PORTS]

if {[llength $registered_ports] + [llength $logic_ports] > 0} {
  set wire $::env(SYN_WIRE)
  set register_out $::env(SYN_REGISTER_OUT)
  set register_in $::env(SYN_REGISTER_IN)

  foreach port $registered_ports {
    if {[get_property $port direction] eq "input"} {
      port_delay $port [expr {$clock_period - $register_in}]
    } else {
      port_delay $port [expr {$clock_period - $register_out}]
    }
  }
  foreach port $logic_ports {
    if {[get_property $port direction] eq "input"} {
      port_delay $port [expr {$register_out + $wire}]
    } else {
      port_delay $port [expr {$wire + $register_in}]
    }
  }

  # Load of the route on our outputs, slew of its last repeater on our inputs
  foreach port [concat $registered_ports $logic_ports] {
    if {[get_property $port direction] eq "input"} {
      set_input_transition $::env(SYN_PORT_SLEW) $port
    } else {
      set_load $::env(SYN_PORT_LOAD) $port
    }
  }
}

foreach port $tied_ports {
  port_delay $port 0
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
