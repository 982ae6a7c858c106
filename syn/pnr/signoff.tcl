# Corner timing and route completeness of a finished layout

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "signoff.tcl: $name is not set"
    exit 3
  }
  return $::env($name)
}

set results [need RESULTS_DIR]
set out [need SIGNOFF_REPORT]
set corners [need CORNERS]

# Libraries per corner, then the design as the flow left it
define_corners {*}$corners
foreach corner $corners {
  foreach library [need [string toupper $corner]_LIB_FILES] {
    read_liberty -corner $corner $library
  }
}
read_db $results/6_final.odb

# Our own constraints, not the flow's copy, so that nothing the flow eased
# on the way counts
read_sdc [need SDC_FILE]
set_propagated_clock [all_clocks]
foreach corner $corners {
  read_spef -corner $corner $results/6_final.spef
}

# A port without a delay or an endpoint without a clock is never timed and
# would not lower the worst slack, so either stops the report
if {![check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
        -no_clock -loops]} {
  puts stderr "signoff.tcl: constraints leave ports or endpoints untimed"
  exit 5
}

set report [open $out w]

# Slack at each corner. A check with no timed path gives a huge slack, which
# would read as a pass, so it stops the report instead.
foreach corner $corners {
  foreach {check flag} {setup -max hold -min} {
    set slack [worst_slack $flag -corner $corner]
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      puts stderr "signoff.tcl: no $check path timed at $corner"
      close $report
      exit 4
    }
    puts $report [format "slack %s %s %.2f" $corner $check $slack]
  }
  report_clock_latency -corner $corner
}

# Nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"
puts $report "end"
close $report
