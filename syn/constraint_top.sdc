# Additions for msl_top timed from the linked unit netlists, read after constraint.sdc

# The core reset leaves the synchronizer in msl_clock_ctrl, which is flattened into the glue, as
# core_rst_n, one unbuffered net with about 46,000 loads. We cut it like the reset ports of a unit
# run. Part of it is data (msl_pwr holds every clock enable open during reset), and those paths
# are timed once the reset tree is built.
set core_reset_net [get_nets -quiet core_rst_n]
if {[llength $core_reset_net] != 1} {
  error "constraint_top.sdc: no core_rst_n net in the glue netlist"
}
set_false_path -through $core_reset_net

# The slew of that net would still reach every gate it feeds, and with no buffer tree it is tens
# of nanoseconds. We disable its driver, so the reset is ideal until placement buffers it.
set core_reset_driver [get_pins -quiet -of_objects $core_reset_net -filter "direction == output"]
if {[llength $core_reset_driver] != 1} {
  error "constraint_top.sdc: no single driver of core_rst_n"
}
set_disable_timing [get_cells -of_objects $core_reset_driver]
