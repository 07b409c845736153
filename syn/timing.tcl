# Post-synthesis timing on data pins

set top $::env(ANF_TOP)
set report_dir $::env(ANF_REPORT_DIR)
set listed_paths 200
set searched_paths 200000
set unit_endpoints 2000

# Load one synthesized database, or link an assembled netlist
puts "timing: reading libraries"
foreach lib $::env(ANF_LIB_FILES) {
  read_liberty $lib
}
if {[info exists ::env(ANF_NETLIST)]} {
  set assembled 1
  foreach lef $::env(ANF_LEF_FILES) {
    read_lef $lef
  }
  puts "timing: reading [file tail $::env(ANF_NETLIST)]"
  read_verilog $::env(ANF_NETLIST)
  link_design $top
} else {
  set assembled 0
  puts "timing: reading [file tail $::env(ANF_DB)]"
  read_db $::env(ANF_DB)
}
read_sdc $::env(ANF_SDC)

# Name the unit of an instance or pin. An assembled netlist keeps the glue
# instance of each unit as the part before the first slash, and glue cells
# keep their first level (two inside a generate scope). A single run names
# the unit by its first two instance levels.
proc unit_of {name} {
  global assembled
  set name [string map {\\ ""} $name]
  set slash [string first "/" $name]
  if {$assembled && $slash > 0} {
    set inside [string range $name 0 [expr {$slash - 1}]]
    if {[string first "/" [string range $name [expr {$slash + 1}] end]] >= 0} {
      return $inside
    }
  }
  set levels [split $name "./"]
  set levels [lrange $levels 0 end-2]
  if {[llength $levels] == 0} {
    return "(top)"
  }
  if {$assembled} {
    if {[string match "g_*" [lindex $levels 0]]} {
      return [join [lrange $levels 0 1] "."]
    }
    return [lindex $levels 0]
  }
  return [join [lrange $levels 0 1] "."]
}

# Count cells, area, flops and RAM macros per unit before buffering
puts "timing: counting cells"
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set unit_cells {}
array set unit_area {}
array set unit_flops {}
array set unit_macros {}
array set macro_count {}
set macro_insts {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [unit_of "[$inst getName]/pin"]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_flops($unit) 0
    set unit_macros($unit) {}
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) \
    + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[string match "fake*" [$master getName]]} {
    lappend unit_macros($unit) [$master getName]
    lappend macro_insts [$inst getName]
    incr macro_count([$master getName])
  } elseif {[$master isSequential]} {
    incr unit_flops($unit)
  }
}
set census [open $report_dir/census.txt w]
puts $census [format "%-24s %9s %12s %8s %s" unit cells area_um2 flops macros]
set total_cells 0
set total_area 0.0
set total_flops 0
foreach unit [lsort [array names unit_cells]] {
  set listed {}
  foreach name [lsort -unique $unit_macros($unit)] {
    lappend listed "[llength [lsearch -all $unit_macros($unit) $name]]x$name"
  }
  puts $census [format "%-24s %9d %12.1f %8d %s" $unit $unit_cells($unit) \
    $unit_area($unit) $unit_flops($unit) [join $listed " "]]
  incr total_cells $unit_cells($unit)
  set total_area [expr {$total_area + $unit_area($unit)}]
  incr total_flops $unit_flops($unit)
}
puts $census [format "%-24s %9d %12.1f %8d" total $total_cells $total_area $total_flops]
foreach name [lsort [array names macro_count]] {
  puts $census [format "macro %-22s %5d" $name $macro_count($name)]
}
close $census

# Skip recovery and removal checks, because the reset net is a single
# unbuffered net until placement and would swamp the report. The unit layouts
# time reset release after the reset tree is buffered.
set sta_recovery_removal_checks_enabled 0

# Rebuild the buffer trees before timing. Abc chains buffers on very large
# fanouts and cannot see the RAM tile pins at all, which would report
# nanoseconds on nets that placement buffers anyway.
puts "timing: buffering high-fanout nets"
remove_buffers

# Put a buffer on every port of a unit before the repair. An unbuffered input
# hands its whole internal load to the unit's timing model, where one glue net
# then drives it for every unit it feeds. The glue run sets ANF_BUFFER_PORTS
# to 0 and keeps the block's own ports as they are.
if {![info exists ::env(ANF_BUFFER_PORTS)] || $::env(ANF_BUFFER_PORTS)} {
  puts "timing: buffering ports"
  buffer_ports -inputs -outputs -buffer_cell BUFx2_ASAP7_75t_R
}
repair_design -pre_placement

# Keep the buffered netlist and a timing model of it for syn/sta.sh
if {[info exists ::env(ANF_RESULT_DIR)]} {
  set result_dir $::env(ANF_RESULT_DIR)
} elseif {[info exists ::env(ANF_DB)]} {
  set result_dir [file dirname $::env(ANF_DB)]
}
if {[info exists result_dir]} {
  puts "timing: writing $result_dir/buffered.v and model.lib"
  write_verilog $result_dir/buffered.v
  set model_name [expr {[info exists ::env(ANF_MODEL_NAME)] ? $::env(ANF_MODEL_NAME) : $top}]
  write_timing_model -library_name ${model_name}_model -cell_name $model_name \
    $result_dir/model.lib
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
puts $summary "reset_release not timed, the reset net is unbuffered before placement"
puts $summary "failing_endpoints [llength $ends]"
puts $summary [format "%-24s %9s %6s %6s %7s %s" unit slack fails depth stage "worst path"]
foreach unit [lsort [array names unit_count]] {
  lassign $unit_worst($unit) slack depth slowest start end
  puts $summary [format "%-24s %9.1f %6d %6d %7.1f %s -> %s" $unit $slack \
    $unit_count($unit) $depth $slowest $start $end]
}
close $summary

# Full reports of the worst failing path of every unit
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

# Worst slack inside every unit and between every pair of units, from the
# worst path of each of the unit's worst endpoints. A pair that does not show
# up there has more slack than the last endpoint searched.
if {$assembled} {
  puts "timing: worst slack per unit and between units"
  array set unit_ends {}
  foreach pin [all_registers -data_pins] {
    lappend unit_ends([unit_of [get_full_name $pin]]) $pin
  }
  foreach name $macro_insts {
    foreach pin [get_pins -quiet -of_objects [get_cells $name] -filter "direction == input"] {
      lappend unit_ends([unit_of [get_full_name $pin]]) $pin
    }
  }

  # Inputs of timing models of other units end paths as well
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] && ![string match "fake*" [$master getName]]} {
      foreach pin [get_pins -quiet -of_objects [get_cells [$inst getName]] \
        -filter "direction == input"] {
        lappend unit_ends([unit_of [get_full_name $pin]]) $pin
      }
    }
  }
  set pairs [open $report_dir/unit_pairs.txt w]
  puts $pairs [format "%-24s %-24s %9s %s" from to slack "worst path"]
  foreach unit [lsort [array names unit_ends]] {
    set paths [find_timing_paths -path_delay max -to $unit_ends($unit) \
      -group_path_count $unit_endpoints -endpoint_path_count 1 -sort_by_slack]
    array unset pair_worst
    array set pair_worst {}
    set last ""
    foreach path_end $paths {
      set slack [get_property $path_end slack]
      set start [get_full_name [get_property $path_end startpoint]]
      set from [unit_of $start]
      if {[llength [get_ports -quiet $start]] > 0} {
        set from "(port)"
      }
      if {![info exists pair_worst($from)]} {
        set pair_worst($from) [list $slack $start [get_full_name [get_property $path_end endpoint]]]
      }
      set last $slack
    }
    foreach from [lsort [array names pair_worst]] {
      lassign $pair_worst($from) slack start end
      puts $pairs [format "%-24s %-24s %9.1f %s -> %s" $from $unit $slack $start $end]
    }
    if {$last ne ""} {
      puts $pairs [format "%-24s %-24s %9.1f %s" "(others)" $unit $last \
        "above this, last of [llength $paths] endpoints searched"]
    }
  }
  close $pairs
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
