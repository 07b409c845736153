# Routed slack per corner and unrouted nets

set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Time reset release as well. The flow's default is the same, but the
# synthesis scripts switch it off, and this report must not depend on that.
set sta_recovery_removal_checks_enabled 1

# Report the worst setup and hold slack of every corner
foreach corner $::env(CORNERS) {
  puts $corner_report [format "corner %s setup %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $corner_report [format "corner %s hold %.1f" $corner [sta::worst_slack -corner $corner -min]]
}

# Report recovery and removal at the asynchronous pins of every corner
set reset_pins [all_registers -async_pins]
puts $corner_report "reset_pins [llength $reset_pins]"
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set worst ""
    if {[llength $reset_pins] > 0} {
      foreach path_end [find_timing_paths -to $reset_pins -path_delay $delay -scenes $corner \
        -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] {
        set slack [get_property $path_end slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst eq ""} {
      puts $corner_report "corner $corner $check none"
    } else {
      puts $corner_report [format "corner %s %s %.1f" $corner $check $worst]
    }
  }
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
