rtl/common/msl_mul32.sv
rtl/sched/msl_sched_pick.sv
rtl/sched/msl_sched_prop_pkg.sv
rtl/sched/msl_sched_prop_div.sv
rtl/sched/msl_sched_prop.sv
rtl/sched/msl_sched_prop_issue.sv
rtl/sched/msl_sched.sv
