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

# Design
set options [list -top $top]
foreach dir $include_dirs {
  lappend options -include $dir
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$files

if {[info exists ::env(SYN_CACHE)] && $::env(SYN_CACHE) ne ""} {
  set_build_cache $::env(SYN_CACHE)
}
set_reset_inputs rst_ni
read_sdc $sdc
set_thread_count $threads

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

write_netlist $reports/netlist.v
