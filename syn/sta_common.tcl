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
