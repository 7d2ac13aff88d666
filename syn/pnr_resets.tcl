# Reset ports timed once the design is placed

# The reset nets are buffered by the resizer after global placement, so from there on their
# recovery and removal checks are real. Each stage that reads the SDC of the floorplan (resizer,
# CTS) lifts the false path of constraint.sdc again, and CTS writes it out for every later stage
# and the routed-design report.
set reset_ports [get_ports -quiet {rst_ni core_rst_ni fe_rst_ni}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}

# Timed in operation, scan bypass off
# test_mode_i stays a false path too. Held at zero it also closes the bypass muxes of the reset
# synchronizers, so a reset pin behind a synchronizer is timed from its last stage and not from
# the reset port around it.
set test_mode_port [get_ports -quiet test_mode_i]
if {[llength $test_mode_port] > 0} {
  set_case_analysis 0 $test_mode_port
}

# Reset stages of the sample FIFO's taken count
# The write reset, which comes from the fe_clk synchronizer, clears the two taken_rst_q stages
# on the core clock, and its release is what they resynchronize. Their recovery and removal from
# fe_clk are false paths. The taken count behind them is reset from the second stage, a
# core-clock path that stays timed.
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set stage_pins {}
  foreach pin [all_registers -clock core_clk -async_pins] {
    if {[regexp {(^|[./])taken_rst_q\[[0-9]+\]} [get_full_name $pin]]} {
      lappend stage_pins $pin
    }
  }
  if {[llength $stage_pins] == 0} {
    error "pnr_resets.tcl: no reset pin of a taken_rst_q stage on core_clk in a design with fe_clk"
  }
  set_false_path -from [get_clocks fe_clk] -to $stage_pins
}
