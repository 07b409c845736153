# Routed slack per corner and unrouted nets

set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Report the worst setup and hold slack of every corner
foreach corner $::env(CORNERS) {
  puts $corner_report [format "corner %s setup %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $corner_report [format "corner %s hold %.1f" $corner [sta::worst_slack -corner $corner -min]]
}

# Count signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $corner_report "unrouted_nets $unrouted"
close $corner_report
