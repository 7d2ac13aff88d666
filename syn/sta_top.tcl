# Worst-corner timing of msl_top linked from the unit netlists and the glue netlist

source [file join [file dirname [info script]] sta_common.tcl]

set top $::env(MSL_TOP)
set report $::env(MSL_TIMING_RPT)

foreach lib $::env(MSL_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(MSL_NETLISTS) {
  read_verilog $netlist
}
link_design $top
foreach sdc $::env(MSL_SDC) {
  read_sdc $sdc
}

set sta_recovery_removal_checks_enabled 0

# Unresolved instances
# OpenSTA turns a missing module into an empty black box and only warns, so every instance of
# the top must be either a library cell or a linked unit netlist.
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units [list [get_full_name $cell] [get_property $cell ref_name]]
  } elseif {[get_property $cell liberty_cell] in {"" NULL}} {
    puts "ERROR black box [get_full_name $cell] of [get_property $cell ref_name]"
    exit 1
  }
}
if {[llength $units] == 0} {
  puts "ERROR no unit instance in $top"
  exit 1
}

# Leaf cells per instance
set leaf_count 0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr leaf_count
  }
}

# Register pins by instance
# Pins are grouped by the first level of their hierarchical name, and glue registers go to the
# top itself.
set clock_pins [dict create]
set data_pins [dict create]
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  set owner [expr {[string first / $name] > 0 ? [lindex [split $name /] 0] : $top}]
  dict lappend clock_pins $owner $pin
}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set owner [expr {[string first / $name] > 0 ? [lindex [split $name /] 0] : $top}]
  dict lappend data_pins $owner $pin
}

# A path end object lives only until the next search, so the worst one is read out at once as
# its slack and its first and last pins.
proc worst_path {args} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1 {*}$args] {
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < [lindex $worst 0]} {
      set points [get_property $path_end points]
      set worst [list $slack [get_property [lindex $points 0] pin] \
        [get_property [lindex $points end] pin]]
    }
  }
  return $worst
}

proc worst_slack {args} {
  return [lindex [worst_path {*}$args] 0]
}

proc slack_text {slack} {
  return [expr {$slack eq "" ? "none" : [format "%.1f" $slack]}]
}

# Flops on the free-running core clock, per instance and glue
set free [free_running_flops [get_ports core_clk_i] $top]
if {$free eq ""} {
  exit 1
}
set free_total 0
foreach unit $units {
  set instance [lindex $unit 0]
  if {![dict exists $free $instance]} {
    dict set free $instance 0
  }
}
dict for {owner count} $free {
  puts "FREE_RUNNING $owner $count"
  incr free_total $count
}
puts "FREE_RUNNING_TOTAL $free_total"

# Whole design
write_full_report $report \
  "Design $top linked from [llength $units] unit netlists and the glue, WC corner, $leaf_count cells"

foreach clock [get_clocks *] {
  set name [get_name $clock]
  set worst [worst_slack -path_group $name]
  if {$worst eq ""} {
    puts "SUMMARY $top clock $name: no constrained path, cells $leaf_count"
    continue
  }
  set failing [find_timing_paths -path_delay max -path_group $name \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.001]
  set internal [worst_slack -path_group $name \
    -from [all_registers -clock $name -clock_pins] -to [all_registers -clock $name -data_pins]]
  puts [format "SUMMARY %s clock %s: worst setup slack %.1f ps, failing endpoints %d, reg-to-reg %s ps, cells %d" \
    $top $name $worst [llength $failing] [slack_text $internal] $leaf_count]
}
if {![crossing_bound $top $leaf_count]} {
  exit 1
}

# Per instance
# Inside counts paths that end in the instance, wherever they start. Leaving counts paths that
# start in the instance and leave it through one of its output pins, towards another instance,
# the glue or an output port. Selecting them by the hierarchical pins keeps the searches small.
set crossing ""
proc keep_worse {path} {
  global crossing
  if {$path ne "" && ($crossing eq "" || [lindex $path 0] < [lindex $crossing 0])} {
    set crossing $path
  }
}
set unit_inputs {}
foreach unit $units {
  lassign $unit instance module
  set cell [get_cells $instance]
  set ends [expr {[dict exists $data_pins $instance] ? [dict get $data_pins $instance] : {}}]
  set starts [expr {[dict exists $clock_pins $instance] ? [dict get $clock_pins $instance] : {}}]
  set outputs [get_pins -of_objects $cell -filter "direction == output"]
  lappend unit_inputs {*}[get_pins -of_objects $cell -filter "direction == input"]
  set inside [expr {[llength $ends] ? [worst_slack -to $ends] : ""}]
  set leaving ""
  if {[llength $starts] && [llength $outputs]} {
    set path [worst_path -from $starts -through $outputs]
    keep_worse $path
    set leaving [lindex $path 0]
  }
  puts "INSTANCE $instance $module [slack_text $inside] [slack_text $leaving]"
}

# Glue registers into the units close the set of paths between instances
if {[dict exists $clock_pins $top] && [llength $unit_inputs]} {
  keep_worse [worst_path -from [dict get $clock_pins $top] -through $unit_inputs]
}

if {$crossing eq ""} {
  puts "ERROR no timed path between instances"
  exit 1
}
lassign $crossing slack start end
puts [format "CROSSING %.1f %s %s" $slack [get_full_name $start] [get_full_name $end]]
set out [open $report a]
puts $out "\nWorst path between instances"
close $out
report_checks -path_delay max -through $start -to $end -fields {fanout cap slew} -digits 1 >> $report

# Worst paths with logic depth
write_worst_paths $::env(MSL_PATHS_RPT) 20
exit 0
