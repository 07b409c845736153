# Post-synthesis timing on data pins

set top $::env(ANF_TOP)
set report_dir $::env(ANF_REPORT_DIR)
set listed_paths 200
set searched_paths 200000

# Load the synthesized design at the slow corner
puts "timing: reading libraries"
foreach lib $::env(ANF_LIB_FILES) {
  read_liberty $lib
}
puts "timing: reading [file tail $::env(ANF_DB)]"
read_db $::env(ANF_DB)
read_sdc $::env(ANF_SDC)

# Skip recovery and removal checks, because the reset net is a single
# unbuffered net until placement and would swamp the report.
set sta_recovery_removal_checks_enabled 0

# Rebuild the buffer trees before timing. Abc chains buffers on very large
# fanouts and cannot see the RAM tile pins at all, which would report
# nanoseconds on nets that placement buffers anyway.
puts "timing: buffering high-fanout nets"
remove_buffers
repair_design -pre_placement

# Name the unit of an endpoint by its first two instance levels
proc unit_of {pin_name} {
  set levels [split [string map {\\ ""} $pin_name] "./"]
  set levels [lrange $levels 0 end-2]
  if {[llength $levels] == 0} {
    return "(top)"
  }
  return [join [lrange $levels 0 1] "."]
}

# Find a path point by name
proc pin_or_port {name} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    return $port
  }
  return [get_pins $name]
}

# Count logic cells after the launching flop or port, leaving out buffers, and
# find the slowest stage, which shows a net that still waits for buffering
proc path_shape {path_end} {
  set depth 0
  set slowest 0.0
  set previous -1.0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {[get_property $pin direction] == "output" && ![get_property $pin is_port]} {
      if {$previous >= 0.0} {
        set slowest [expr {max($slowest, $arrival - $previous)}]
        set cell [get_property [get_cells -of_objects $pin] ref_name]
        if {![string match "BUF*" $cell]} {
          incr depth
        }
      }
      set previous $arrival
    }
  }
  return [list $depth $slowest]
}

puts "timing: searching failing endpoints"
set wns [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set whs [sta::time_sta_ui [sta::worst_slack_cmd min]]
set ends [find_timing_paths -path_delay max -group_path_count $searched_paths \
  -endpoint_path_count 1 -slack_max 0 -sort_by_slack]

# List the worst endpoints and collect the worst path of every unit
set listing [open $report_dir/failing_endpoints.txt w]
puts $listing [format "%-9s %-6s %-7s %s" slack depth stage "startpoint -> endpoint"]
array set unit_count {}
array set unit_worst {}
set index 0
foreach path_end $ends {
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of $end]
  if {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
    set unit_worst($unit) [list $slack {*}[path_shape $path_end] $start $end]
  }
  incr unit_count($unit)
  if {$index < $listed_paths} {
    lassign [path_shape $path_end] depth slowest
    puts $listing [format "%-9.1f %-6d %-7.1f %s -> %s" $slack $depth $slowest $start $end]
  }
  incr index
}
close $listing

# Summary
set summary [open $report_dir/summary.txt w]
puts $summary "top $top"
puts $summary [format "clock_period_ps %.0f" [get_property [lindex [all_clocks] 0] period]]
puts $summary [format "worst_setup_slack_ps %.1f" $wns]
puts $summary [format "total_negative_setup_slack_ps %.1f" $tns]
puts $summary [format "worst_hold_slack_ps %.1f" $whs]
puts $summary "failing_endpoints [llength $ends]"
puts $summary [format "%-24s %9s %6s %6s %7s %s" unit slack fails depth stage "worst path"]
foreach unit [lsort [array names unit_count]] {
  lassign $unit_worst($unit) slack depth slowest start end
  puts $summary [format "%-24s %9.1f %6d %6d %7.1f %s -> %s" $unit $slack \
    $unit_count($unit) $depth $slowest $start $end]
}
close $summary

# Full reports of the worst path of every unit
set unit_file $report_dir/unit_paths.txt
close [open $unit_file w]
foreach unit [lsort [array names unit_worst]] {
  lassign $unit_worst($unit) slack depth slowest start end
  set unit_report [open $unit_file a]
  puts $unit_report "Unit $unit"
  close $unit_report
  report_checks -through [pin_or_port $start] -to [pin_or_port $end] \
    -fields {net fanout} -digits 1 >> $unit_file
}

# Full reports of the worst paths
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} \
  -digits 1 > $report_dir/worst_paths.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $report_dir/hold_paths.txt
puts [format "timing: worst setup slack %.1f ps, total %.1f ps, %d failing endpoints" \
  $wns $tns [llength $ends]]

# Fail the run on a setup violation
if {[llength $ends] > 0} {
  exit 1
}
