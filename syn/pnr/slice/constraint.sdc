# Slice constraints for layout (times in ps)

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

# Memory-side AXI ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock $data_inputs
set_input_delay -min 35 {*}$port_clock $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] {*}$port_clock [all_outputs]
set_output_delay -min 0 {*}$port_clock [all_outputs]

# Ports between blocks, budgeted as in synthesis (syn/synth.mk). The route
# between blocks takes 800 ps. A port that leaves one of our registers must
# be ready 350 ps after the edge, and one that a register of ours takes at
# its edge must arrive 200 ps before it. A port with logic on our side gets
# what the route and the far side's register leave. Every output drives the
# route's first wire and repeater, and every input sees the slew of its last
# repeater (about 60 ps at WC and 30 ps at BC).
set wire 800
set register_out 350
set register_in 200

proc budget {delay names} {
  global port_clock
  foreach name $names {
    set ports [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      error "constraint.sdc: no port $name"
    }
    if {[get_property [lindex $ports 0] direction] eq "input"} {
      set_input_delay -max $delay {*}$port_clock $ports
      set_input_transition -max 60 $ports
      set_input_transition -min 30 $ports
    } else {
      set_output_delay -max $delay {*}$port_clock $ports
      set_load 28 $ports
    }
  }
}

# Into our registers
budget [expr {$clock_period - $register_in}] {
  req_valid_i req_i wdat_valid_i wdat_i srsp_valid_i srsp_i rdat_grant_i
  snp_taken_i rsp_taken_i rdat_taken_i cfg_i inject_i maint_valid_i maint_i
}

# Out of our registers
budget [expr {$clock_period - $register_out}] {
  req_ready_o req_allowance_o wdat_ready_o srsp_ready_o
  rdat_valid_o rdat_o rsp_pending_o rsp_valid_o rsp_o snp_pending_o
  snp_valid_o snp_o maint_ready_o maint_done_o victim_event_o error_event_o
  init_done_o
}

# Into our logic, from registers on the far side
budget [expr {$register_out + $wire}] {rsp_grant_i snp_grant_i}

# Out of our logic, to registers on the far side
budget [expr {$register_in + $wire}] {rdat_pending_o}

# Reset
set_input_delay -max [expr {0.2 * $clock_period}] {*}$port_clock [get_ports rst_ni]
set_input_delay -min 35 {*}$port_clock [get_ports rst_ni]
