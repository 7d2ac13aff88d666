rtl/common/msl_mul32.sv
rtl/sched/msl_sched_pkg.sv
rtl/sched/msl_sched_pick.sv
rtl/sched/msl_sched_prop_pkg.sv
rtl/sched/msl_sched_prop_div.sv
rtl/sched/msl_sched_prop.sv
rtl/sched/msl_sched_prop_issue.sv
rtl/sched/msl_sched_elig.sv
rtl/sched/msl_sched_job.sv
rtl/sched/msl_sched_store.sv
rtl/sched/msl_sched_chan.sv
rtl/sched/msl_sched_power.sv
rtl/sched/msl_sched.sv
