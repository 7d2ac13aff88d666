# Mesolite unit and top constraints, ASAP7 units (ps)

set clk_period 2220
set fe_clk_period 31250

# Interface budget as a fraction of the owning clock period
set io_max_fraction 0.30

# Units take clk_i, the top takes core_clk_i
set core_clk_port [get_ports -quiet {clk_i core_clk_i}]
if {[llength $core_clk_port] != 1} {
  error "constraint.sdc: expected exactly one of clk_i or core_clk_i"
}
create_clock -name core_clk -period $clk_period $core_clk_port

set fe_clk_port [get_ports -quiet fe_clk_i]
if {[llength $fe_clk_port] > 0} {
  create_clock -name fe_clk -period $fe_clk_period $fe_clk_port

  # The clocks are asynchronous, and every crossing ends in a synchronizer. The Gray pointers and
  # counts of the sample FIFO and the rate-switch event are read correctly only while the skew
  # between their bits stays under one core period, and the buses qualified by a synchronized
  # flag (the switch target, the lost-sample count) must settle within that period too. We
  # therefore bound every crossing to one core period without the clock latencies instead of
  # cutting it, and drop its hold check, which has no meaning between these clocks.
  foreach {from to} {core_clk fe_clk fe_clk core_clk} {
    set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $clk_period
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# Sample-side pins belong to the sample clock, everything else to the core clock. The front-end
# power enable is named for the front end but is driven from a core flop, so it is timed on the
# core clock.
proc msl_port_clock {name} {
  if {[string match fe_* $name] && $name ne "fe_enable_o" && [llength [get_clocks -quiet fe_clk]] > 0} {
    return fe_clk
  }
  return core_clk
}

# Ports are timed from the clock arrival at one register of this unit (-reference_pin), because
# a neighbouring unit hangs on the same clock tree and its registers see the clock about as late
# as ours, at every corner. With ideal clocks that arrival is zero. A fixed minimum input delay of
# 10% of the period (222 ps) fell 150 to 230 ps short of the lane's insertion delay at WC and
# asked CTS for 5,205 hold buffers. The minimum delays are zero, because a neighbouring register
# changes no earlier than its clock edge, and our clock-to-output time covers its hold time.
proc msl_reference_pin {clock} {
  set names {}
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    lappend names [get_full_name $pin]
  }
  if {[llength $names] == 0} {
    return {}
  }
  return [list -reference_pin [get_pins [lindex [lsort $names] 0]]]
}

foreach clock_object [all_clocks] {
  set clock [get_name $clock_object]
  set io_budget($clock) [expr {[get_property [get_clocks $clock] period] * $io_max_fraction}]
  set io_options($clock) [concat -clock $clock [msl_reference_pin $clock]]
}

foreach port [all_inputs -no_clocks] {
  set clock [msl_port_clock [get_name $port]]
  set_input_delay -max $io_budget($clock) {*}$io_options($clock) $port
  set_input_delay -min 0 {*}$io_options($clock) $port
}

foreach port [all_outputs] {
  set clock [msl_port_clock [get_name $port]]
  set_output_delay -max $io_budget($clock) {*}$io_options($clock) $port
  set_output_delay -min 0 {*}$io_options($clock) $port
}

# Resets and test mode
# The reset trees are built after placement, so until then only data pins are timed. A place and
# route run lifts the reset part once the design is placed (syn/pnr_resets.tcl).
set static_ports [get_ports -quiet {rst_ni core_rst_ni fe_rst_ni test_mode_i}]
if {[llength $static_ports] > 0} {
  set_false_path -from $static_ports
}
