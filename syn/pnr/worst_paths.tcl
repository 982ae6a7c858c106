# Worst setup paths between registers of a finished layout, one per end register

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "worst_paths.tcl: $name is not set"
    exit 3
  }
  return $::env($name)
}

set results [need RESULTS_DIR]
set out [need PATHS_REPORT]
set corners [need CORNERS]
set corner [lindex $corners 0]
set count [expr {[info exists ::env(PATH_COUNT)] ? $::env(PATH_COUNT) : 10}]

# Libraries, design, our own constraints and the extracted wires, as in signoff.tcl
define_corners {*}$corners
foreach name $corners {
  foreach library [need [string toupper $name]_LIB_FILES] {
    read_liberty -corner $name $library
  }
}
read_db $results/6_final.odb
read_sdc [need SDC_FILE]
set_propagated_clock [all_clocks]
foreach name $corners {
  read_spef -corner $name $results/6_final.spef
}

# A port's name has no pin separator. Paths from or to a port are left out,
# because their budget is the constraint's and not the block's own logic.
proc at_port {object} {
  return [expr {[string first / [get_full_name $object]] < 0}]
}

# One line per end register (its name without the bit), worst first
set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 20000 \
  -endpoint_path_count 1 -sort_by_slack]
set report [open $out w]
set seen {}
set listed 0
foreach path $paths {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  if {[at_port $start] || [at_port $end]} {
    continue
  }
  set end_name [get_full_name $end]
  set register [regsub {/[^/]+$} $end_name ""]
  set register [regsub {\$.*$} $register ""]
  set register [regsub {\\?\[[0-9]+\\?\]$} $register ""]
  if {[dict exists $seen $register]} {
    continue
  }
  dict set seen $register 1
  puts $report [format "%s %.2f %s %s" $corner [get_property $path slack] \
    [get_full_name $start] $end_name]
  if {[incr listed] == $count} {
    break
  }
}
if {$listed == 0} {
  puts stderr "worst_paths.tcl: no path between registers timed at $corner"
  close $report
  exit 4
}
puts $report "end"
close $report
