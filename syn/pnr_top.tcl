# Reduced top cut down to the units under layout

set top $::env(DESIGN_NAME)
set kept {}
foreach unit $::env(HGM_PNR_UNITS) {
  lappend kept "$top/u_[string range $unit 4 end]"
}

# Drop the instances of units not laid out in this pass
foreach cell [tee -q -s result.string select -list $top/c:*] {
  if {[lsearch -exact $kept $cell] < 0} {
    delete $cell
  }
}

# Cut every net between units and keep the instances that are left. Only the
# unit netlists are used, and an interface signal that several units drive in
# part would otherwise fail the multiple-driver check once undriven bits are tied.
delete $top/w:* $top/x:* %d
setattr -set keep 1 $top/c:*
