# Power of one SAIF window by unit, by kind of cell and by clock domain, with the activity of the pins behind it

set top $::env(MSL_POWER_TOP)
set scope $::env(MSL_POWER_SCOPE)
set saif $::env(MSL_POWER_SAIF)

foreach lib $::env(MSL_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(MSL_NETLISTS) {
  read_verilog $netlist
}
link_design $top

# Clock domains
# The clocks are first put on the ports only to find the domain of every clock pin, and then replaced by
# virtual clocks as in power.tcl, so that the clock pins keep their simulated activity.
create_clock -name core_clk -period 2222 [get_ports -quiet {core_clk_i clk_i}]
create_clock -name fe_clk -period 125000 [get_ports -quiet fe_clk_i]
proc clock_root {pin} {
  set names {}
  foreach clock [get_property $pin clocks] {
    lappend names [get_property $clock name]
  }
  return [expr {[llength $names] > 0 ? [join [lsort $names] +] : "none"}]
}

# Cell kinds
proc kind_of {cell} {
  set ref [get_property $cell ref_name]
  if {[string match fakeram* $ref]} {
    return macro
  } elseif {[string match ICG* $ref]} {
    return gate
  } elseif {[regexp {^(DFF|DHL|DLL|SDF)} $ref]} {
    return flop
  }
  return logic
}

proc clock_pin {cell} {
  foreach name {CLK clk} {
    set pin [get_pins -quiet [get_full_name $cell]/$name]
    if {[llength $pin] > 0} {
      return $pin
    }
  }
  return ""
}

proc density {pin} {
  return [lindex [get_property $pin activity] 0]
}

# Instance powers as one list of name, internal and switching
proc instance_power {cells} {
  sta::redirect_string_begin
  report_power -instances $cells -format json -digits 6
  set text [sta::redirect_string_end]
  set result {}
  foreach {all name internal switching} [regexp -all -inline \
      {"name": "([^"]+)",\s*"internal": ([-0-9.e+]+),\s*"switching": ([-0-9.e+]+)} $text] {
    lappend result [string map {\\ ""} $name] $internal $switching
  }
  return $result
}

# Leaf cells by unit, kind and clock root
set leaves [get_cells -hierarchical * -filter "is_hierarchical==0"]
array set group {}
array set sum {}
foreach cell $leaves {
  set name [string map {\\ ""} [get_full_name $cell]]
  set unit [expr {[string first / $name] > 0 ? [lindex [split $name /] 0] : "glue"}]
  set kind [kind_of $cell]
  set root -
  if {$kind ne "logic"} {
    set pin [clock_pin $cell]
    if {$pin ne ""} {
      set root [clock_root $pin]
    }
  }
  set group($name) [list $unit $kind $root]
}
delete_clock [all_clocks]
create_clock -name core_clk -period 2222
create_clock -name fe_clk -period 125000
read_saif -scope $scope $saif

foreach {name internal switching} [instance_power $leaves] {
  lassign $group($name) unit kind root
  set key "$unit $kind $root"
  if {![info exists sum($key)]} {
    set sum($key) {0 0 0}
  }
  lassign $sum($key) count total_internal total_switching
  set sum($key) [list [expr {$count + 1}] [expr {$total_internal + $internal}] [expr {$total_switching + $switching}]]
}
foreach key [lsort [array names sum]] {
  lassign $sum($key) count internal switching
  puts [format "DETAIL_KIND %-16s %-6s %-34s %6d %10.3f %10.3f" {*}$key $count [expr {1e6 * $internal}] \
    [expr {1e6 * $switching}]]
}

# Clock pins
# The clock pin of every flop, clock gate and macro is set to no activity and the power taken again, so the
# difference is the power of the clock pins and of the gated clock nets.
proc unit_totals {} {
  global leaves group
  array set total {}
  foreach {name internal switching} [instance_power $leaves] {
    set unit [lindex $group($name) 0]
    set kind [lindex $group($name) 1]
    set key "$unit $kind"
    if {![info exists total($key)]} {
      set total($key) 0
    }
    set total($key) [expr {$total($key) + $internal + $switching}]
  }
  return [array get total]
}
array set before [unit_totals]
set clock_pins {}
foreach cell $leaves {
  set kind [lindex $group([string map {\\ ""} [get_full_name $cell]]) 1]
  if {$kind eq "logic"} {
    continue
  }
  set pin [clock_pin $cell]
  if {$pin ne ""} {
    lappend clock_pins $pin
  }
  if {$kind eq "gate"} {
    lappend clock_pins [get_pins [get_full_name $cell]/GCLK]
  }
}
set_power_activity -pins $clock_pins -density 0 -duty 0
array set after [unit_totals]
foreach key [lsort [array names before]] {
  puts [format "DETAIL_CLOCK %-16s %-6s %10.3f" {*}$key [expr {1e6 * ($before($key) - $after($key))}]]
}
read_saif -scope $scope $saif

# Pin activity of the macros and of the front-end pins, in transitions per microsecond
foreach cell $leaves {
  if {[lindex $group([string map {\\ ""} [get_full_name $cell]]) 1] eq "macro"} {
    set name [get_full_name $cell]
    set line "DETAIL_MACRO $name"
    foreach pin_name {clk ce_in we_in} {
      set pin [get_pins -quiet $name/$pin_name]
      if {[llength $pin] > 0} {
        append line [format " %s %.4f" $pin_name [expr {1e-6 * [density $pin]}]]
      }
    }
    puts $line
  }
}
foreach port [get_ports -quiet {fe_clk_i fe_valid_i fe_blank_i fe_data_i* fe_enable_o}] {
  puts [format "DETAIL_PORT %-14s %.4f" [get_full_name $port] [expr {1e-6 * [density $port]}]]
}

# Highest leaf powers
set ranked {}
foreach {name internal switching} [instance_power $leaves] {
  lappend ranked [list $name [expr {$internal + $switching}]]
}
foreach entry [lrange [lsort -real -decreasing -index 1 $ranked] 0 59] {
  lassign $entry name total
  lassign $group($name) unit kind root
  puts [format "DETAIL_TOP %-80s %-6s %-10s %8.3f" $name $kind $root [expr {1e6 * $total}]]
}
