# Worst-corner timing of a synthesized Mesolite netlist

source [file join [file dirname [info script]] sta_common.tcl]

set top $::env(MSL_TOP)
set report $::env(MSL_TIMING_RPT)

foreach lib $::env(MSL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MSL_NETLIST)
link_design $top
read_sdc $::env(MSL_SDC)

# Recovery and removal are left out because the reset nets are still unbuffered
set sta_recovery_removal_checks_enabled 0

# The ORFS netlist is flat, so every instance is a library cell
set cell_count [llength [get_cells *]]

# Full report
write_full_report $report "Design $top, WC corner, $cell_count cells"

# One line per clock
foreach clock [get_clocks *] {
  set name [get_name $clock]
  set paths [find_timing_paths -path_delay max -path_group $name -group_path_count 1]
  if {[llength $paths] == 0} {
    puts "SUMMARY $top clock $name: no constrained path, cells $cell_count"
    continue
  }
  set worst [get_property [lindex $paths 0] slack]
  set failing [find_timing_paths -path_delay max -path_group $name \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.001]
  # Port budgets are guesses until the top is closed, so the internal figure is kept apart
  set internal [find_timing_paths -path_delay max -path_group $name -group_path_count 1 \
    -from [all_registers -clock $name -clock_pins] -to [all_registers -clock $name -data_pins]]
  set reg_worst [expr {[llength $internal] > 0 ? [format "%.1f ps" [get_property [lindex $internal 0] slack]] : "none"}]
  puts [format "SUMMARY %s clock %s: worst setup slack %.1f ps, failing endpoints %d, reg-to-reg %s, cells %d" \
    $top $name $worst [llength $failing] $reg_worst $cell_count]
}

if {![crossing_bound $top $cell_count]} {
  exit 1
}

# Flops on the free-running core clock
set free [free_running_flops [get_ports -quiet {clk_i core_clk_i}] $top]
if {$free eq ""} {
  exit 1
}
set free_total 0
dict for {owner count} $free {
  incr free_total $count
}
puts "FREE_RUNNING $top $free_total"

# Worst paths with logic depth
write_worst_paths $::env(MSL_PATHS_RPT) 10
exit 0
