# Routed-design summary: DRC count and setup and hold slack at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

# Parasitics from the routed wires when the platform has extraction rules
if {[env_var_exists_and_non_empty RCX_RULES]} {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set parasitics extracted
} else {
  estimate_parasitics -global_routing
  set parasitics estimated
}

# DRC violations left by the detailed router
set drc_count 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set stream [open $drc_file r]
  foreach line [split [read $stream] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $stream
}
puts "PNR routed yes, DRC violations $drc_count, parasitics $parasitics"

proc msl_slack_summary {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path_end $paths {
    set tns [expr {$tns + [get_property $path_end slack]}]
  }
  set worst [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
  set wns [expr {[llength $worst] > 0 ? [get_property [lindex $worst 0] slack] : 0.0}]
  return [format "WNS %.1f ps, TNS %.1f ps, failing endpoints %d" $wns $tns [llength $paths]]
}

foreach corner $::env(CORNERS) {
  puts "PNR $corner setup: [msl_slack_summary $corner max]"
  puts "PNR $corner hold: [msl_slack_summary $corner min]"
}
exit 0
