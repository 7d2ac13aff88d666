# Reset ports timed from CTS on

# The resizer buffers the reset nets during placement, so from CTS on their recovery and removal
# checks are real, and the false path of constraint.sdc is lifted for every later stage and for
# the routed-design report. test_mode_i stays false, because it is static in operation.
set reset_ports [get_ports -quiet {rst_ni core_rst_ni fe_rst_ni}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
