# Routed-design checks of one run

set results $::env(HGM_RESULTS)
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
if {[file exists $results/6_final.spef]} {
  read_spef $results/6_final.spef
} else {
  puts "check_pnr: no extracted parasitics"
  exit 1
}

set failures 0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count standard cells and macros, and their area, without fill and tap cells
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts [format "check_pnr: cells %d" $cells]
puts [format "check_pnr: area %.1f um2" $area]

# Count signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] != "SIGNAL"} {
    continue
  }
  set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "check_pnr: unrouted signal nets $unrouted"
if {$unrouted > 0} {
  incr failures
}

# Report setup and hold slack of every corner
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set slack [sta::worst_slack -$delay -scene $corner]
    puts [format "check_pnr: %s %s worst slack %.1f ps" $corner $kind $slack]
    if {$slack < 0} {
      incr failures
      report_checks -scenes $corner -path_delay $delay -fields {slew cap} -digits 1
    }
  }
}
exit [expr {$failures > 0}]
