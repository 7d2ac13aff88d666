rtl/sched/msl_sched_pick.sv
rtl/sched/msl_sched.sv
