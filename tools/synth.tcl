# Synthesis and timing of one block for make synth

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 3
  }
  return $::env($name)
}

set top [need SYN_TOP]
set reports [need SYN_REPORTS]
set sdc [need SYN_SDC]
set libraries [need SYN_LIBS]
set file_list [need SYN_FILELIST]
set units [need SYN_UNITS]
set threads [expr {[info exists ::env(SYN_THREADS)] ? $::env(SYN_THREADS) : 2}]
set parameters [expr {[info exists ::env(SYN_PARAMS)] ? $::env(SYN_PARAMS) : ""}]
set kept [expr {[info exists ::env(SYN_KEEP)] ? $::env(SYN_KEEP) : ""}]
set boxes [expr {[info exists ::env(SYN_BOXES)] ? $::env(SYN_BOXES) : ""}]
set models [expr {[info exists ::env(SYN_MODELS)] ? $::env(SYN_MODELS) : ""}]
set crossings [expr {[info exists ::env(SYN_CROSSINGS)] ? $::env(SYN_CROSSINGS) : ""}]
file mkdir $reports

# Sources and include folders of a file list, nested lists included
proc expand_list {path} {
  set sources {}
  set dirs {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      lappend dirs [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      lassign [expand_list [string trim [string range $line 3 end]]] more_sources more_dirs
      lappend sources {*}$more_sources
      lappend dirs {*}$more_dirs
    } else {
      lappend sources $line
    }
  }
  close $channel
  return [list $sources $dirs]
}
lassign [expand_list $file_list] files include_dirs

# Libraries: standard cells first, they set the time unit to ps
foreach library $libraries {
  read_liberty $library
}

# Timing models of blocks that are read as black boxes
foreach model $models {
  if {![file exists $model]} {
    puts stderr "synth.tcl: no model $model"
    exit 3
  }
  read_liberty $model
}

# Design
set options [list -top $top]
foreach dir $include_dirs {
  lappend options -include $dir
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
foreach box $boxes {
  lappend options -blackbox $box
}
if {$kept ne ""} {
  set_keep_hierarchy -in_place {*}$kept
}
read_rtl {*}$options {*}$files

if {[info exists ::env(SYN_CACHE)] && $::env(SYN_CACHE) ne ""} {
  set_build_cache $::env(SYN_CACHE)
}
set_reset_inputs rst_ni
read_sdc $sdc
set_thread_count $threads

# Figures of the layout estimate that a run replaces (tools/flow.mk)
if {[info exists ::env(SYN_FIGURES)] && $::env(SYN_FIGURES) ne ""} {
  set_layout_estimate -figures $::env(SYN_FIGURES)
}

# A port between blocks that was renamed or removed would leave the new port
# at the edge budget, so every named pattern must still match a port
set port_patterns {}
if {[info exists ::env(SYN_INNER_PORTS)]} {
  lappend port_patterns {*}$::env(SYN_INNER_PORTS)
}
foreach pattern $port_patterns {
  if {[llength [get_ports -quiet $pattern]] == 0} {
    puts stderr "synth.tcl: no port of $top matches $pattern"
    exit 3
  }
}

# The run's setup margin (see the constraints) and the ports between blocks,
# which are timed on clk_registers without it, so that the summary can add
# the margin back to each path that had it
set margin 0
if {[info exists ::env(SYN_SETUP_MARGIN)] && $::env(SYN_SETUP_MARGIN) ne ""} {
  set margin $::env(SYN_SETUP_MARGIN)
}
set margin_report [open $reports/setup_margin.txt w]
puts $margin_report "margin $margin"
foreach pattern $port_patterns {
  puts $margin_report "inner $pattern"
}
close $margin_report

synthesize

# Reports
report_results > $reports/results.txt
report_cell_usage > $reports/cells.txt
report_memories > $reports/memories.txt
report_estimate -path_count 2000 > $reports/estimate.txt
report_checks -path_count 10 > $reports/paths.txt
report_checks -path_count 100000 -format end > $reports/endpoints.txt

# Worst path into each unit, by the instance prefix of its endpoint
set unit_report [open $reports/units.txt w]
foreach unit $units {
  lassign [split $unit =] name pattern
  set ends [get_cells -quiet $pattern]
  puts $unit_report "Unit $name ($pattern): [llength $ends] cells"
  close $unit_report
  if {[llength $ends] > 0} {
    report_checks -to $ends -path_count 1 >> $reports/units.txt
  }
  set unit_report [open $reports/units.txt a]
}
close $unit_report

# Worst path from each input and to each output, by port name
set port_groups [dict create]
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in {clk_i rst_ni}} {
    continue
  }
  dict lappend port_groups [regsub {\[[0-9]+\]$} $name ""] $port
}
set port_report [open $reports/ports.txt w]
foreach base [lsort [dict keys $port_groups]] {
  set ports [dict get $port_groups $base]
  set direction [expr {[get_property [lindex $ports 0] direction] eq "input" ? "inputs" : "outputs"}]
  set option [expr {$direction eq "inputs" ? "-from" : "-to"}]
  puts $port_report "Ports $base $direction: [llength $ports]"
  puts $port_report "Bits [get_full_name [lindex $ports 0]] [get_full_name [lindex $ports end]]"
  close $port_report
  report_checks $option $ports -path_count 1 >> $reports/ports.txt
  set port_report [open $reports/ports.txt a]
}
close $port_report

# Worst path through the border of each kept block or black box, by the
# nets of a kept module's ports or the pins of a box
set crossing_report [open $reports/crossings.txt w]
foreach crossing $crossings {
  lassign [split $crossing =] name pattern
  set through {}
  set kind nets
  foreach part [split $pattern ,] {
    lappend through {*}[get_nets -quiet $part]
  }
  if {[llength $through] == 0} {
    set kind pins
    foreach part [split $pattern ,] {
      lappend through {*}[get_pins -quiet $part]
    }
  }
  puts $crossing_report "Crossing $name ($pattern): [llength $through] $kind"
  close $crossing_report
  if {[llength $through] > 0} {
    report_checks -through $through -path_count 1 >> $reports/crossings.txt
  }
  set crossing_report [open $reports/crossings.txt a]
}
close $crossing_report

write_netlist $reports/netlist.v
