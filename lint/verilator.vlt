`verilator_config

// Assertion macros sample every reset through "disable iff", which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously. No RTL flop uses a
// reset synchronously, and elab checks the synthesized design without the assertions.
lint_off -rule SYNCASYNCNET -file "*"

// Shared package constants; not every build uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/msl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/host/msl_host_pkg.sv"

// context_init takes the whole command and reads only the fields of a channel start
lint_off -rule UNUSEDSIGNAL -file "*rtl/msl_pkg.sv" -match "*'cmd'*"

// Each loop datapath section moves its own stage word from stage to stage, and a stage reads only
// the fields it computes with. Product and quotient helpers keep their full width for the same
// reason.
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/msl_loop_window.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/msl_loop_disc.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/msl_loop_filter.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/msl_loop_lock.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/msl_loop_divider.sv" -match "*'last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/msl_loop_update.sv" -match "*'flags_after'*"

// The divider checks its quotient against a reference taken at its own latency
lint_off -rule TICKCOUNT -file "*rtl/loop/msl_loop_divider.sv"

// Data-extraction package constants; not every build uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/data/msl_data_pkg.sv"

// Propagation package constants; a build without the propagation unit uses none of them
lint_off -rule UNUSEDPARAM -file "*rtl/sched/msl_sched_prop_pkg.sv"

// Rate-switch package constants; the front-end port and the measurement unit use only a few
lint_off -rule UNUSEDPARAM -file "*rtl/rs/msl_rs_pkg.sv"

// The front-end port, stream monitor and rate switch report their own gate enables, which only
// the bound checkers of the testbench read
lint_off -rule UNUSEDSIGNAL -file "*rtl/msl_top.sv" -match "*'fe_core_clk_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msl_top.sv" -match "*'monitor_clk_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msl_top.sv" -match "*'rs_clk_en'*"
