# Report procedures shared by the unit and linked-top timing runs

# Header line, worst setup and hold paths, and slew and capacitance violators
proc write_full_report {report header} {
  set out [open $report w]
  puts $out $header
  close $out
  report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 >> $report
  report_checks -path_delay min -group_path_count 3 -digits 1 >> $report
  report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report
}

# Worst endpoints with their slack and logic depth, one per line
proc write_worst_paths {file count} {
  set deep [open $file w]
  foreach path_end [find_timing_paths -path_delay max -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack] {
    set points [get_property $path_end points]
    set start [get_full_name [get_property [lindex $points 0] pin]]
    set end [get_full_name [get_property [lindex $points end] pin]]
    # Logic depth counts cell outputs, leaving out the Q pin of a launching register
    set depth [expr {[llength [get_ports -quiet $start]] > 0 ? 0 : -1}]
    foreach point [lrange $points 1 end] {
      if {[get_property [get_property $point pin] direction] == "output"} {
        incr depth
      }
    }
    puts $deep [format "%.1f\t%d\t%s\t%s" [get_property $path_end slack] $depth $start $end]
  }
  close $deep
}

# Flops on the free-running clock
# A flop counts when its clock pin sits on the net of the clock port itself, in any level of the
# hierarchy, and not behind a clock gate. Every leaf pin on that net must be a register clock pin,
# a clock-gate input or a RAM macro clock, so a buffer or any other load there stops the count
# instead of hiding the flops behind it. Returns a dict of owner (first level of the instance
# name, or the top) to count, or an empty string with the reason printed as ERROR. A flat unit
# netlist puts every flop under the top.
proc free_running_flops {port top} {
  set registers [dict create]
  foreach pin [all_registers -clock_pins] {
    dict set registers [get_full_name $pin] 1
  }
  set counts [dict create $top 0]
  set loads 0
  foreach pin [get_fanout -from $port -flat -trace_arcs all -pin_levels 1] {
    set name [get_full_name $pin]
    if {$name eq [get_full_name $port]} {
      continue
    }
    incr loads
    set cell [get_cells -of_objects $pin]
    set ref [get_property $cell ref_name]
    if {[string match ICG* $ref]} {
      continue
    }
    if {[string match fakeram* $ref]} {
      continue
    }
    if {![dict exists $registers $name]} {
      puts "ERROR free-running count: [get_full_name $port] drives $name of $ref"
      return ""
    }
    set instance [get_full_name $cell]
    set owner [expr {[string first / $instance] > 0 ? [lindex [split $instance /] 0] : $top}]
    dict incr counts $owner
  }
  if {$loads == 0} {
    puts "ERROR free-running count: no load on [get_full_name $port]"
    return ""
  }
  return $counts
}

# Worst slack of a path list
# find_timing_paths returns the worst path of each group in group order, not by slack.
proc worst_slack_of {paths} {
  set worst [get_property [lindex $paths 0] slack]
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return $worst
}

# Clock-crossing bound
# OpenSTA puts the set_max_delay paths of the crossings into a group of their own, "path delay",
# and leaves them out of the groups of both clocks. An unknown group name only warns and returns
# the paths of every group, so the name is checked before the search. Returns the worst slack
# and the count of failing endpoints, "none" for a design without the sample clock, or an empty
# list when a design with the sample clock has no path in the group. Further options (-scenes)
# go to find_timing_paths.
proc crossing_slack {args} {
  set group "path delay"
  set paths {}
  if {[sta::is_path_group_name $group]} {
    set paths [find_timing_paths -path_delay max -path_group [list $group] -group_path_count 1 {*}$args]
  }
  if {[llength $paths] == 0} {
    if {[llength [get_clocks -quiet fe_clk]] > 0} {
      return {}
    }
    return none
  }
  set worst [worst_slack_of $paths]
  set failing [find_timing_paths -path_delay max -path_group [list $group] \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.001 {*}$args]
  return [list $worst [llength $failing]]
}

# Prints the summary and a BOUND line with the worst slack and the failing endpoints (or BOUND
# none), or returns 0 with the reason printed as ERROR
proc crossing_bound {top cell_count} {
  set bound [crossing_slack]
  if {$bound eq ""} {
    puts "ERROR no path in the \"path delay\" group of the clock-crossing bound"
    return 0
  }
  if {$bound eq "none"} {
    puts "SUMMARY $top clock-crossing bound: no constrained path, cells $cell_count"
    puts "BOUND none"
    return 1
  }
  lassign $bound worst failing
  puts [format "SUMMARY %s clock-crossing bound (group path delay): worst setup slack %.1f ps, failing endpoints %d, cells %d" \
    $top $worst $failing $cell_count]
  puts [format "BOUND %.1f %d" $worst $failing]
  return 1
}
