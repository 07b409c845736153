# Setup timing of a synthesized netlist in OpenSTA

set top $::env(ANF_TOP)
set report_file $::env(ANF_REPORT)
set listed_paths [expr {[info exists ::env(ANF_PATHS)] ? $::env(ANF_PATHS) : 20}]
set searched_paths [expr {[info exists ::env(ANF_SEARCH) ] ? $::env(ANF_SEARCH) : 5000}]
set model_files [expr {[info exists ::env(ANF_MODEL_FILES)] ? $::env(ANF_MODEL_FILES) : {}}]
set start [clock seconds]

proc progress {message} {
  global start
  puts "sta: $message ([expr {[clock seconds] - $start}] s)"
}

# Read libraries, models and netlists
progress "reading libraries"
foreach lib $::env(ANF_LIB_FILES) {
  read_liberty $lib
}
set model_cells {}
foreach model $model_files {
  read_liberty $model
  set handle [open $model]
  while {[gets $handle line] >= 0} {
    if {[regexp {^\s*cell\s*\(\s*"?([^")]+)"?\s*\)} $line -> name]} {
      lappend model_cells $name
    }
  }
  close $handle
  progress "model [file tail $model]"
}
foreach netlist $::env(ANF_NETLISTS) {
  progress "reading $netlist"
  read_verilog $netlist
}

# Link with every module resolved, because a blackbox would drop its paths
progress "linking $top"
if {![link_design -no_black_boxes $top]} {
  puts "sta: $top does not link"
  exit 1
}
read_sdc $::env(ANF_SDC)

# Leave out recovery and removal, because the reset tree is unbuffered. The
# unit layouts time reset release.
set sta_recovery_removal_checks_enabled 0

# Find the units: hierarchical instances and timing models at the top level
set unit_names {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical] \
    || [lsearch -exact $model_cells [get_property $cell ref_name]] >= 0} {
    lappend unit_names [string map {\\ ""} [get_full_name $cell]]
  }
}
progress "[llength $unit_names] units in $top"

# Name the unit of a pin or port
proc unit_of {name} {
  global unit_names top
  set name [string map {\\ ""} $name]
  if {[llength [get_ports -quiet $name]] > 0} {
    return "(port)"
  }
  set slash [string first "/" $name]
  if {$slash > 0} {
    set instance [string range $name 0 [expr {$slash - 1}]]
    if {[lsearch -exact $unit_names $instance] >= 0} {
      return $instance
    }
  }
  return $top
}

# Count logic cells on a path, leaving out buffers
proc logic_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output" || [get_property $pin is_port]} {
      continue
    }
    set cell [get_property [get_cells -of_objects $pin] ref_name]
    if {![string match "BUF*" $cell]} {
      incr depth
    }
  }
  return $depth
}

# Keep the worst path of every pair of units
array set pair_worst {}
proc note_paths {paths} {
  global pair_worst
  foreach path_end $paths {
    set slack [get_property $path_end slack]
    set start_pin [get_full_name [get_property $path_end startpoint]]
    set end_pin [get_full_name [get_property $path_end endpoint]]
    set pair [list [unit_of $start_pin] [unit_of $end_pin]]
    if {![info exists pair_worst($pair)] || $slack < [lindex $pair_worst($pair) 0]} {
      set pair_worst($pair) [list $slack [logic_depth $path_end] $start_pin $end_pin]
    }
  }
}

# Totals over every endpoint
progress "timing"
set wns [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set failing [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max -0.01]
progress [format "worst setup slack %.1f ps, total %.1f ps, %d failing endpoints" \
  $wns $tns [llength $failing]]

# Worst endpoints, then the paths into and out of every unit. The endpoint
# count applies to every clock's path group, so a pair that shows up in none
# of these searches has more slack than the last endpoint of the tightest
# group that was cut off.
set worst_ends [find_timing_paths -path_delay max -group_path_count $searched_paths \
  -endpoint_path_count 1 -sort_by_slack]
note_paths $worst_ends
array set group_ends {}
array set group_last {}
set last_slack 0.0
foreach path_end $worst_ends {
  set group [get_name [get_property $path_end endpoint_clock]]
  incr group_ends($group)
  set group_last($group) [get_property $path_end slack]
  set last_slack [expr {max($last_slack, $group_last($group))}]
}
foreach group [array names group_ends] {
  if {$group_ends($group) >= $searched_paths} {
    set last_slack [expr {min($last_slack, $group_last($group))}]
  }
}
foreach unit $unit_names {
  set cell [get_cells $unit]
  set inputs [get_pins -of_objects $cell -filter "direction == input"]
  set outputs [get_pins -of_objects $cell -filter "direction == output"]
  if {[get_property $cell is_hierarchical]} {
    note_paths [find_timing_paths -path_delay max -through $inputs \
      -group_path_count $searched_paths -endpoint_path_count 1 -sort_by_slack]
  } else {
    note_paths [find_timing_paths -path_delay max -to $inputs \
      -group_path_count $searched_paths -endpoint_path_count 1 -sort_by_slack]
  }
  note_paths [find_timing_paths -path_delay max -through $outputs \
    -group_path_count $searched_paths -endpoint_path_count 1 -sort_by_slack]
  progress "paths of $unit"
}

# Write the report
set report [open $report_file w]
puts $report "design $top"
foreach netlist $::env(ANF_NETLISTS) {
  puts $report "netlist $netlist"
}
foreach model $model_files {
  puts $report "model $model"
}
foreach lib $::env(ANF_LIB_FILES) {
  puts $report "liberty $lib"
}
puts $report [format "clock %s %.0f" [get_name [lindex [all_clocks] 0]] \
  [get_property [lindex [all_clocks] 0] period]]
puts $report "wires none, before placement with ideal clocks and no parasitics"
puts $report "checks setup only, hold waits for the clock tree and reset release for the unit layouts"
puts $report ""
puts $report "== summary"
puts $report [format "worst_setup_slack_ps %.1f" $wns]
puts $report [format "total_negative_setup_slack_ps %.1f" $tns]
puts $report "failing_endpoints [llength $failing]"
puts $report "units [llength $unit_names]"
puts $report [format "unlisted_pairs_above_ps %.1f" $last_slack]
puts $report ""
puts $report "== unit pairs"
puts $report [format "%-28s %-28s %9s %5s %s" from to slack_ps depth "startpoint -> endpoint"]
foreach pair [lsort [array names pair_worst]] {
  lassign $pair from to
  lassign $pair_worst($pair) slack depth start_pin end_pin
  puts $report [format "%-28s %-28s %9.1f %5d %s -> %s" $from $to $slack $depth \
    $start_pin $end_pin]
}
puts $report ""
puts $report "== worst setup paths"
close $report
report_checks -path_delay max -group_path_count $listed_paths -fields {fanout cap slew} \
  -digits 1 >> $report_file
set report [open $report_file a]
puts $report ""
puts $report "== end"
close $report
progress "report in $report_file"
