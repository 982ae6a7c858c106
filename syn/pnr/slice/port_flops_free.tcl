# Port flops free again after global placement, for legalization

set freed 0
foreach flop $::port_flops {
  $flop setPlacementStatus PLACED
  incr freed
}
puts "port_flops_free.tcl: $freed port flops left to the legalizer"
