# Mesolite unit and top constraints, ASAP7 units (ps)

set clk_period 2220
set fe_clk_period 31250

# Interface budgets as a fraction of the owning clock period
set io_max_fraction 0.30

# A core-clock input is launched by a flop of a neighbouring unit on the same clock tree, whose
# clock arrives about as late as ours (five or six buffer levels after CTS), so it changes no
# earlier than 10% of the period after the ideal edge. An output is captured by such a flop and
# must hold for as long, hence the negative minimum output delay. A zero minimum against a
# propagated clock asked CTS for hold buffers on every input of the lane. Sample-side pins keep
# a zero minimum.
set io_min_fraction 0.10

# Units take clk_i, the top takes core_clk_i
set core_clk_port [get_ports -quiet {clk_i core_clk_i}]
if {[llength $core_clk_port] != 1} {
  error "constraint.sdc: expected exactly one of clk_i or core_clk_i"
}
create_clock -name core_clk -period $clk_period $core_clk_port

set fe_clk_port [get_ports -quiet fe_clk_i]
if {[llength $fe_clk_port] > 0} {
  create_clock -name fe_clk -period $fe_clk_period $fe_clk_port
  set_clock_groups -asynchronous -group {core_clk} -group {fe_clk}
}

# Sample-side pins belong to the sample clock, everything else to the core clock
proc msl_port_clock {name} {
  if {[string match fe_* $name] && [llength [get_clocks -quiet fe_clk]] > 0} {
    return fe_clk
  }
  return core_clk
}

proc msl_clock_period {clock} {
  return [get_property [get_clocks $clock] period]
}

proc msl_min_delay {clock} {
  global io_min_fraction
  if {$clock eq "fe_clk"} {
    return 0
  }
  return [expr {[msl_clock_period $clock] * $io_min_fraction}]
}

foreach port [all_inputs -no_clocks] {
  set clock [msl_port_clock [get_name $port]]
  set budget [expr {[msl_clock_period $clock] * $io_max_fraction}]
  set_input_delay -max $budget -clock $clock $port
  set_input_delay -min [msl_min_delay $clock] -clock $clock $port
}

foreach port [all_outputs] {
  set clock [msl_port_clock [get_name $port]]
  set budget [expr {[msl_clock_period $clock] * $io_max_fraction}]
  set_output_delay -max $budget -clock $clock $port
  set_output_delay -min [expr {-[msl_min_delay $clock]}] -clock $clock $port
}

# Resets and test mode
# The reset trees are built after placement, so until then only data pins are timed.
set static_ports [get_ports -quiet {rst_ni core_rst_ni fe_rst_ni test_mode_i}]
if {[llength $static_ports] > 0} {
  set_false_path -from $static_ports
}
