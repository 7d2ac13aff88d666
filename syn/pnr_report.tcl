# Routed-design summary of one unit, a PNR and a PNR_BOUND line per corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
source [file join [file dirname [info script]] pnr_resets.tcl]
source [file join [file dirname [info script]] sta_common.tcl]

proc fail {message} {
  puts "PNR_ERROR $message"
  exit 1
}

proc read_report {name} {
  if {![file readable $name]} {
    fail "missing report $name"
  }
  set stream [open $name r]
  set text [read $stream]
  close $stream
  return $text
}

# Area and utilization from the router's own log, before the filler cells
set route_log $::env(LOG_DIR)/5_2_route.log
set area_lines [regexp -all -inline -line {^Design area .*$} [read_report $route_log]]
if {[llength $area_lines] == 0} {
  fail "no design area line in $route_log"
}
if {![regexp {^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$} [lindex $area_lines end] \
      -> area utilization]} {
  fail "cannot parse '[lindex $area_lines end]' in $route_log"
}

# Violations left by the detailed router, every line must belong to a violation record
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count 0
foreach line [split [read_report $drc_file] "\n"] {
  if {[regexp {^violation type: } $line]} {
    incr drc_count
  } elseif {![regexp {^\s*$|^\s+(srcs|bbox|comment)[ :=]} $line]} {
    fail "cannot parse '$line' in $drc_file"
  }
}

# Wall time and peak memory of the flow, from the closing line of every stage log. A stage that
# was run again counts with its last run only.
set stage_logs [lsort [glob -nocomplain -directory $::env(LOG_DIR) {[1-5]_[0-9]_*.log}]]
foreach stage {1_2_yosys 2_1_floorplan 3_3_place_gp 4_1_cts 5_1_grt 5_2_route} {
  if {[lsearch -glob $stage_logs */$stage.log] < 0} {
    fail "missing stage log $stage.log in $::env(LOG_DIR)"
  }
}
set wall_seconds 0.0
set peak_kb 0
foreach log $stage_logs {
  set lines [regexp -all -inline -line {^Elapsed time: .*$} [read_report $log]]
  if {[llength $lines] == 0} {
    fail "no elapsed time line in $log"
  }
  if {![regexp {^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\. .*Peak memory: ([0-9]+)KB\.$} \
        [lindex $lines end] -> hours minutes seconds memory_kb]} {
    fail "cannot parse '[lindex $lines end]' in $log"
  }
  scan "0$hours 0$minutes $seconds" %d%d%f hours minutes seconds
  set wall_seconds [expr {$wall_seconds + 3600 * $hours + 60 * $minutes + $seconds}]
  set peak_kb [expr {max($peak_kb, $memory_kb)}]
}

# Cells leave out fillers and taps, unrouted nets are signal nets with pins but no wire
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {![is_physical_only_master [$inst getMaster]]} {
    incr cells
  }
}
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND} && [$net getITermCount] + [$net getBTermCount] > 1 \
      && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

if {![env_var_exists_and_non_empty RCX_RULES]} {
  fail "no RCX_RULES for this platform"
}

# One extraction corner serves both timing corners, so only the cells differ between them
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/msl_pnr_report.spef
read_spef $::env(RESULTS_DIR)/msl_pnr_report.spef

proc worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
  if {[llength $paths] == 0} {
    fail "no $delay path at corner $corner"
  }
  return [worst_slack_of $paths]
}

set failed 0
foreach corner $::env(CORNERS) {
  set setup [worst_slack $corner max]
  set hold [worst_slack $corner min]
  puts [format "PNR %s cells %d area %.0f utilization %.0f setup %.1f hold %.1f drc %d unrouted %d\
    wall %.0f min peak %.1f GB" $corner $cells $area $utilization $setup $hold $drc_count $unrouted \
    [expr {$wall_seconds / 60}] [expr {$peak_kb / 1048576.0}]]
  if {$setup < 0 || $hold < 0} {
    set failed 1
  }

  set bound [crossing_slack -scenes $corner]
  if {$bound eq ""} {
    fail "no path in the \"path delay\" group of the clock-crossing bound at corner $corner"
  }
  if {$bound eq "none"} {
    puts "PNR_BOUND $corner none"
    continue
  }
  lassign $bound worst failing
  puts [format "PNR_BOUND %s slack %.1f failing %d" $corner $worst $failing]
  if {$worst < 0} {
    set failed 1
  }
}
if {$failed || $drc_count > 0 || $unrouted > 0} {
  puts "PNR_FAIL negative slack, clock-crossing bound broken, DRC violations or unrouted nets"
  exit 1
}
exit 0
