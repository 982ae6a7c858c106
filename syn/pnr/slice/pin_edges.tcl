# Pin edges of the register files, before detailed routing

# The register file models leave a 0.1 um strip of M4 free of obstruction
# along their pin edge. The router dropped vias onto the pins there and ran
# M4 patches and M5 stubs into the strip, and 1,601 of the 1,602 violations
# left after six rounds of the first route lay on these edges. We keep M5
# off the pin column and M4 off the inner end of the strip, so that each pin
# is reached by a plain M4 wire from outside the macro. The M4 block starts
# past the end-of-line keep-out of a wire that ends on the pin.

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set m4 [$tech findLayer M4]
set m5 [$tech findLayer M5]

proc dbu {microns} {
  return [ord::microns_to_dbu $microns]
}

set count 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {![string match fakeregfile* [$master getName]]} {
    continue
  }
  set box [$instance getBBox]
  set bottom [$box yMin]
  set top [$box yMax]

  # R0 has its pins on the left edge, MY on the right
  if {[$instance getOrient] eq "R0"} {
    set edge [$box xMin]
    set inward 1
  } elseif {[$instance getOrient] eq "MY"} {
    set edge [$box xMax]
    set inward -1
  } else {
    error "pin_edges.tcl: [$instance getName] is turned [$instance getOrient]"
  }

  set strip [list [expr {$edge + $inward * [dbu 0.075]}] [expr {$edge + $inward * [dbu 0.1]}]]
  set column [list [expr {$edge - $inward * [dbu 0.5]}] [expr {$edge + $inward * [dbu 0.1]}]]
  odb::dbObstruction_create $block $m4 \
    [tcl::mathfunc::min {*}$strip] $bottom [tcl::mathfunc::max {*}$strip] $top
  odb::dbObstruction_create $block $m5 \
    [tcl::mathfunc::min {*}$column] $bottom [tcl::mathfunc::max {*}$column] $top
  incr count
}
puts "pin_edges.tcl: pin edges of $count register files closed on M4 and M5"
