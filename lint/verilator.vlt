`verilator_config

// Assertion macros sample every reset through "disable iff", which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously. No RTL flop uses a
// reset synchronously, and elab checks the synthesized design without the assertions.
lint_off -rule SYNCASYNCNET -file "*"
