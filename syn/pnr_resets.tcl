# Reset ports timed once the design is placed

# The reset nets are buffered by the resizer after global placement, so from there on their
# recovery and removal checks are real. Each stage that reads the SDC of the floorplan (resizer,
# CTS) lifts the false path of constraint.sdc again, and CTS writes it out for every later stage
# and the routed-design report. test_mode_i stays false, because it is static in operation.
set reset_ports [get_ports -quiet {rst_ni core_rst_ni fe_rst_ni}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
