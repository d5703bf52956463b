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

proc by_name {first second} {
  return [string compare [$first getName] [$second getName]]
}

proc size_of {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] \
    [expr {double([$master getHeight]) / $dbu}]]
}

# Take the master and place of a row of parts, none by default
set part_master ""
set part_row -1
if {[info exists ::env(HGM_PNR_PART_ROW)]} {
  lassign $::env(HGM_PNR_PART_ROW) part_master part_row
}

# Split the macros into lanes, parts and register files
set lanes {}
set parts {}
set files {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set master [[$inst getMaster] getName]
  if {[string match fakeregfile_* $master]} {
    lappend files $inst
  } elseif {$master eq $part_master} {
    lappend parts $inst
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

# A row of parts, when there is one, stands between two rows of lanes and
# moves the rows above it up by its height and one row channel
set part_height 0
if {[llength $parts] > 0} {
  lassign [size_of [lindex $parts 0]] part_width part_height
}

proc row_y {row} {
  upvar bottom bottom row_channel row_channel lane_height lane_height part_row part_row \
    part_height part_height
  set y [expr {$bottom + $row_channel + $row * ($lane_height + $row_channel)}]
  if {$part_row >= 0 && $row >= $part_row} {
    set y [expr {$y + $part_height + $row_channel}]
  }
  return $y
}

foreach inst $lanes {
  set lane [index_of $inst $::macro_index]
  set x [column_x [expr {$lane % $columns}]]
  place_macro -macro_name [$inst getName] -location [list $x [row_y [expr {$lane / $columns}]]] \
    -orientation R0
}

# Centre each part under its own share of the columns, in name order
if {[llength $parts] > 0} {
  set parts [lsort -command by_name $parts]
  set span [expr {$columns / [llength $parts]}]
  if {$span < 1 || $span * [llength $parts] != $columns} {
    error "pnr_array: [llength $parts] parts do not share $columns columns evenly"
  }
  set y [expr {$bottom + $row_channel + $part_row * ($lane_height + $row_channel)}]
  puts "pnr_array: placing [llength $parts] parts of $part_width by $part_height um\
    after lane row $part_row"
  set index 0
  foreach inst $parts {
    set first [expr {$index * $span}]
    set center [expr {([column_x $first] + [column_x [expr {$first + $span - 1}]] + $lane_width) / 2}]
    place_macro -macro_name [$inst getName] -location [list [expr {$center - $part_width / 2}] $y] \
      -orientation R0
    incr index
  }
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
  set y [expr {[row_y [expr {$lane / $columns}]] + ($lane_height - $file_height) / 2}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
