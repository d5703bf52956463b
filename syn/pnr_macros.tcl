# Register-file stack in the middle of the core

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

proc column_order {first second} {
  set key_first 0
  set key_second 0
  regexp {g_column\\?\[(\d+)} [$first getName] -> key_first
  regexp {g_column\\?\[(\d+)} [$second getName] -> key_second
  if {$key_first != $key_second} {
    return [expr {$key_first - $key_second}]
  }
  return [string compare [$first getName] [$second getName]]
}

# Take the register files, column by column
set macros {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend macros $inst
  }
}
set macros [lsort -command column_order $macros]
set master [[lindex $macros 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

# Place them back to back in pairs, pins facing outwards, one pair above the
# other. The pins of these macros sit on one long edge on M4, so a pin edge that
# faces another macro, or a die edge at a halo's distance, has too few tracks to
# escape on.
set rows [expr {([llength $macros] + 1) / 2}]
set pitch [expr {$height + 2 * $halo_y}]
set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set center_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
set bottom [expr {$center_y - ($rows * $pitch - 2 * $halo_y) / 2.0}]
puts "pnr_macros: stacking [llength $macros] register files in $rows pairs"
set index 0
foreach inst $macros {
  set row [expr {$index / 2}]
  set right [expr {$index % 2}]
  incr index
  set x [expr {$center_x - $width + $right * $width}]
  set y [expr {$bottom + $row * $pitch}]
  place_macro -macro_name [$inst getName] -location [list $x $y] \
    -orientation [expr {$right ? "MY" : "R0"}]
}
