# Lane array with register files in its channels

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(HGM_PNR_ARRAY) columns rows file_channel channel row_channel

# Order the macros by the index of this generate block, g_lane for lanes
set ::macro_index g_lane
if {[info exists ::env(HGM_PNR_ARRAY_INDEX)]} {
  set ::macro_index $::env(HGM_PNR_ARRAY_INDEX)
}

proc index_of {inst pattern} {
  set index 0
  regexp "$pattern\\\\?\\\[(\\d+)" [$inst getName] -> index
  return $index
}

proc by_lane {first second} {
  return [expr {[index_of $first $::macro_index] - [index_of $second $::macro_index]}]
}

proc by_column {first second} {
  return [expr {[index_of $first g_column] - [index_of $second g_column]}]
}

proc size_of {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] \
    [expr {double([$master getHeight]) / $dbu}]]
}

# Split the macros into lanes and register files
set lanes {}
set files {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend files $inst
  } else {
    lappend lanes $inst
  }
}
set lanes [lsort -command by_lane $lanes]
set files [lsort -command by_column $files]
if {[llength $lanes] != $columns * $rows} {
  error "pnr_array: [llength $lanes] lanes do not fill $columns by $rows"
}
lassign [size_of [lindex $lanes 0]] lane_width lane_height
set left [expr {double([$core xMin]) / $dbu}]
set bottom [expr {double([$core yMin]) / $dbu}]
puts "pnr_array: placing [llength $lanes] lanes of $lane_width by $lane_height um\
  in $rows rows of $columns, with channels of $file_channel, $channel and $row_channel um"

# Place lane i at row i / columns and column i % columns. The gap left of every
# odd column holds a register file and is file_channel wide, every other gap and
# the core edge are channel wide, and the rows are row_channel apart.
proc column_x {column} {
  upvar left left lane_width lane_width file_channel file_channel channel channel
  return [expr {$left + $channel + $column * $lane_width + ($column + 1) / 2 * $file_channel +
    $column / 2 * $channel}]
}

foreach inst $lanes {
  set lane [index_of $inst $::macro_index]
  set x [column_x [expr {$lane % $columns}]]
  set y [expr {$bottom + $row_channel + ($lane / $columns) * ($lane_height + $row_channel)}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}

# Each register file holds the bits of two neighbouring lanes. Place it in the
# channel between them against the right lane, with its pins facing left, so
# that its pin edge keeps most of the channel in front of it.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set per_file [expr {[llength $lanes] / max(1, [llength $files])}]
if {[llength $files] > 0 && $per_file != 2} {
  error "pnr_array: the file channels hold one register file per two lanes, not $per_file"
}
foreach inst $files {
  lassign [size_of $inst] file_width file_height
  set lane [expr {[index_of $inst g_column] * $per_file}]
  set column [expr {$lane % $columns + $per_file - 1}]
  set x [expr {[column_x $column] - $halo_x - $file_width}]
  set y [expr {$bottom + $row_channel + ($lane / $columns) * ($lane_height + $row_channel) +
    ($lane_height - $file_height) / 2}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
