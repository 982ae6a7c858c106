# Flow hook after detailed routing: repair_routed_timing on extracted wires

# Extraction is exact, as in the final report, so that a hold path repaired
# here reads the same there. A selective extraction only estimates the nets
# away from the worst setup slack, and the near misses of hold are among them.
set extract_args [list -exact -ext_model_file $::env(RCX_RULES)]

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set began [clock seconds]

# Hold is aimed 1 ps past zero, because filler placement and the final
# extraction come after this step and a path left at exactly zero could end
# a fraction under it.
log_cmd repair_routed_timing -rounds 2 -hold_margin 1 \
  -extract_args $extract_args \
  -route_args [list -output_drc $drc_report]
puts [format "routed_repair.tcl: %.1f minutes" [expr {([clock seconds] - $began) / 60.0}]]

# The route report must describe the wires as they are now, not those of the
# first route, so the violations are counted again
log_cmd detailed_route -check_only -output_drc $drc_report
