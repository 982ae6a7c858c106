# Slice macro placement: data bands at the bottom and top, tags in the middle

# Macros are only mirrored, never turned, so that their M4 pins stay on
# horizontal tracks. R0 has the pins on the left edge, MY on the right.

set core [ord::get_db_core]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_top [ord::dbu_to_microns [$core yMax]]

# Space between two macros back to back. It is kept under twice the row
# halo so that no row is left between them, because such a narrow row
# would get no tap cells.
set back_gap 4.0

# The netlist may keep the brackets of a name escaped, so macros are looked
# up by their name without backslashes
set macro_names [dict create]
foreach instance [[ord::get_db_block] getInsts] {
  if {[[$instance getMaster] isBlock]} {
    dict set macro_names [string map {\\ {}} [$instance getName]] [$instance getName]
  }
}
set placed [dict create]

proc place {name x y orientation} {
  if {![dict exists $::macro_names $name]} {
    error "macros.tcl: no macro $name"
  }
  place_macro -macro_name [dict get $::macro_names $name] -location [list $x $y] \
    -orientation $orientation
  dict set ::placed $name 1
}

proc macro_size {master} {
  set cell [[ord::get_db] findMaster $master]
  return [list [ord::dbu_to_microns [$cell getWidth]] [ord::dbu_to_microns [$cell getHeight]]]
}

# Data bands
lassign [macro_size fakeram7_2048x39] data_width data_height
set pairs 8
set pair_pitch [expr {($core_right - $core_left + $back_gap) / $pairs}]
set data_channel [expr {$pair_pitch - $back_gap - 2 * $data_width}]
puts "macros.tcl: data channels of [format %.2f $data_channel] um"

foreach {band y banks} [list bottom $core_bottom {0 1} top [expr {$core_top - $data_height}] {2 3}] {
  for {set pair 0} {$pair < $pairs} {incr pair} {
    set bank [lindex $banks [expr {$pair / 4}]]
    set column [expr {2 * ($pair % 4)}]
    set x [expr {$core_left + $pair * $pair_pitch}]
    set prefix "u_data_ctrl.g_bank\[$bank\].u_bank.u_ram.g_macros.g_rows\[0\]"
    place "$prefix.g_columns\[$column\].g_2048x39.u_macro" $x $y MY
    place "$prefix.g_columns\[[expr {$column + 1}]\].g_2048x39.u_macro" \
      [expr {$x + $data_width + $data_channel}] $y R0
  }
}

# Middle island: register files, tag columns and their channels
lassign [macro_size fakeram7_64x256] tag_width tag_height
lassign [macro_size fakeregfile_128x64] file_width file_height
lassign [macro_size fakeregfile_64x64] small_width small_height
set tag_channel 30.0
set tags_per_column 5
set island_width [expr {2 * $file_width + 4 * $tag_width + 2 * $tag_channel + 3 * $back_gap}]
set middle_x [expr {($core_left + $core_right) / 2}]
set middle_y [expr {($core_bottom + $core_top) / 2}]
set x [expr {$middle_x - $island_width / 2}]

# Register files on the left: atomic operands
set stack [list]
for {set column 0} {$column < 2} {incr column} {
  lappend stack "u_atomic.u_operands.g_macros.g_rows\[0\].g_columns\[$column\].g_64x64.u_macro" $small_height
}

proc place_stack {stack x middle_y gap orientation} {
  set height [expr {-$gap}]
  foreach {name size} $stack {
    set height [expr {$height + $size + $gap}]
  }
  set y [expr {$middle_y - $height / 2}]
  foreach {name size} $stack {
    place $name $x $y $orientation
    set y [expr {$y + $size + $gap}]
  }
}

place_stack $stack $x $middle_y $back_gap R0
set x [expr {$x + $file_width + $back_gap}]

# The response queue stands by the router's edge, because its read data
# leave as rdat_o within the 350 ps of a register-out port, a fifth of it
# the macro's own clock-to-output. Its pins face the edge across a channel
# of standard cells, and the ports' wires pass over it on M5 and above.
set queue_channel 20.0
set stack [list]
for {set column 0} {$column < 5} {incr column} {
  lappend stack "u_data_ctrl.u_resp_queue.u_storage.g_macros.g_rows\[0\].g_columns\[$column\].g_128x64.u_macro" $file_height
}
place_stack $stack [expr {$core_left + $queue_channel}] $middle_y $back_gap R0

# Tag columns, bank 0 to 3, in facing pairs
for {set bank 0} {$bank < 4} {incr bank} {
  set stack [list]
  for {set column 0} {$column < $tags_per_column} {incr column} {
    lappend stack "u_tag_pipe.u_banks.g_bank\[$bank\].u_ram.g_macros.g_rows\[0\].g_columns\[$column\].g_64x256.u_macro" $tag_height
  }
  if {$bank % 2 == 0} {
    place_stack $stack $x $middle_y $back_gap MY
    set x [expr {$x + $tag_width + $tag_channel}]
  } else {
    place_stack $stack $x $middle_y $back_gap R0
    set x [expr {$x + $tag_width + $back_gap}]
  }
}

# Register files on the right: write-back buffer, then tracker line buffer
set stack [list]
for {set column 0} {$column < 4} {incr column} {
  lappend stack "u_wb_axi.u_data.g_macros.g_rows\[0\].g_columns\[$column\].g_128x64.u_macro" $file_height
}
for {set column 0} {$column < 4} {incr column} {
  lappend stack "u_tracker.u_linebuf.u_linebuf.g_macros.g_rows\[0\].g_columns\[$column\].g_128x64.u_macro" $file_height
}
place_stack $stack $x $middle_y $back_gap MY

# Every macro has its place here, and keeps it
if {[dict size $placed] != [dict size $macro_names]} {
  error "macros.tcl: [dict size $placed] of [dict size $macro_names] macros placed"
}
foreach instance [[ord::get_db_block] getInsts] {
  if {[[$instance getMaster] isBlock]} {
    $instance setPlacementStatus FIRM
  }
}
