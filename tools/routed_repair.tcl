# Flow hook after detailed routing: repair_routed_timing on extracted wires

# Extraction is exact, as in the final report, so that a hold path repaired
# here reads the same there. A selective extraction only estimates the nets
# away from the worst setup slack, and the near misses of hold are among them.
set extract_args [list -exact -ext_model_file $::env(RCX_RULES)]

# Setup repair takes on the same share of failing ends as the flow's
set repair_args {}
if {[info exists ::env(TNS_END_PERCENT)] && $::env(TNS_END_PERCENT) ne ""} {
  lappend repair_args -repair_tns $::env(TNS_END_PERCENT)
}

# Hold is aimed 1 ps past zero, because filler placement and the final
# extraction come after this step and a path left at exactly zero could end
# a fraction under it.
set began [clock seconds]
log_cmd repair_routed_timing -rounds 2 -hold_margin 1 \
  -extract_args $extract_args -repair_args $repair_args

puts "routed_repair.tcl: [expr {([clock seconds] - $began) / 60.0}] minutes"
report_worst_slack -max
report_worst_slack -min
