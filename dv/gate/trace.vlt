`verilator_config
// Gate-level builds trace the netlists only. The RTL units and packages below rtl/ stay out of the
// SAIF, while rtl/msl_top.sv stays traced so that the netlist instances it holds are traced as well.
// The top checker, kept while the glue is RTL, stays out too.
tracing_off -file "*/rtl/*/*"
tracing_off -file "*/rtl/msl_pkg.sv"
tracing_off -file "*/msl_top_checker.sv"
tracing_off -file "*/top_checker_bind.sv"
