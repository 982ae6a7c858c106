# Port flops at their pins, before global placement

# A register-in port has 200 ps and a register-out port 350 ps for the flop
# and the wire between it and the die's edge, so the flop must stand at its
# pin. Every flop whose D an input port drives through buffers, inverters
# and at most two gates (the enable of a register, a valid qualified by its
# ready), or whose Q or QN drives an output port through buffers and
# inverters alone, is put at its pin's height against the core edge and
# fixed there while global placement spreads the rest, so that the logic
# around it is pulled to the edge too. port_flops_free.tcl lets them go
# again for legalization.

set block [ord::get_db_block]
set core [$block getCoreArea]

proc is_flop {master} {
  return [string match *DFF* [$master getName]]
}

proc is_repeater {master} {
  set name [$master getName]
  return [expr {[string match BUF* $name] || [string match INV* $name] || [string match HB* $name]}]
}

# Flops behind an input port
proc flops_after {net depth gates} {
  set flops {}
  if {$depth > 6} {
    return $flops
  }
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] ne "INPUT"} {
      continue
    }
    set instance [$iterm getInst]
    set master [$instance getMaster]
    if {[is_flop $master] && [[$iterm getMTerm] getName] eq "D"} {
      lappend flops $instance
    } elseif {![is_flop $master] && ![$master isBlock]} {
      set passed [expr {$gates + ([is_repeater $master] ? 0 : 1)}]
      if {$passed > 2} {
        continue
      }
      foreach output [$instance getITerms] {
        if {[$output getIoType] eq "OUTPUT" && [$output getNet] ne "NULL"} {
          lappend flops {*}[flops_after [$output getNet] [expr {$depth + 1}] $passed]
        }
      }
    }
  }
  return $flops
}

# The flop in front of an output port
proc flops_before {net depth} {
  if {$depth > 6} {
    return {}
  }
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] ne "OUTPUT"} {
      continue
    }
    set instance [$iterm getInst]
    set master [$instance getMaster]
    if {[is_flop $master]} {
      return [list $instance]
    } elseif {[is_repeater $master]} {
      foreach input [$instance getITerms] {
        if {[$input getIoType] eq "INPUT" && [$input getNet] ne "NULL"} {
          return [flops_before [$input getNet] [expr {$depth + 1}]]
        }
      }
    }
  }
  return {}
}

# A port bit that fans out to more flops than this is left alone, since a
# heap of them at one pin would only stretch their other paths
set most_per_pin 4

set ::port_flops {}
set pinned 0
set skipped 0
foreach bterm [$block getBTerms] {
  set net [$bterm getNet]
  if {$net eq "NULL" || [$net getSigType] ni {SIGNAL}} {
    continue
  }
  if {[$bterm getIoType] eq "INPUT"} {
    set flops [lsort -unique [flops_after $net 0 0]]
  } else {
    set flops [flops_before $net 0]
  }
  if {[llength $flops] == 0} {
    continue
  }
  if {[llength $flops] > $most_per_pin} {
    incr skipped
    continue
  }

  set pin [$bterm getBBox]
  set y [expr {([$pin yMin] + [$pin yMax]) / 2}]
  foreach flop $flops {
    if {[$flop getPlacementStatus] in {FIRM LOCKED COVER}} {
      continue
    }
    set width [[$flop getMaster] getWidth]
    set height [[$flop getMaster] getHeight]
    if {[$pin xMin] - [$core xMin] < [$core xMax] - [$pin xMax]} {
      set x [$core xMin]
    } else {
      set x [expr {[$core xMax] - $width}]
    }
    set bottom [expr {max([$core yMin], min($y - $height / 2, [$core yMax] - $height))}]
    $flop setLocation $x $bottom
    $flop setPlacementStatus FIRM
    lappend ::port_flops $flop
    incr pinned
  }
}
puts "port_flops.tcl: $pinned flops fixed at their pins, $skipped port bits with more than $most_per_pin flops left free"
