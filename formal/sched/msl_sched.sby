# Scheduler pick rules at four channels, by k-induction, and a cover of the cases they rest on
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top msl_sched_formal -I include pkg.sv sched_pkg.sv ram_1p.sv sched_pick.sv prop.sv prop_issue.sv sched_elig.sv sched_job.sv sched_store.sv sched_chan.sv sched_power.sv sched.sv formal.sv
prep -top msl_sched_formal
# Split the wide registers so that the context data and RAMs, which no property reads, drop
# out, and fold the tree inputs above the four channels to constants.
splitcells
opt -full
opt_dff -sat
opt_clean

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
pkg.sv ../../rtl/msl_pkg.sv
sched_pkg.sv ../../rtl/sched/msl_sched_pkg.sv
ram_1p.sv ../../rtl/common/msl_ram_1p.sv
sched_pick.sv ../../rtl/sched/msl_sched_pick.sv
sched_elig.sv ../../rtl/sched/msl_sched_elig.sv
sched_job.sv ../../rtl/sched/msl_sched_job.sv
sched_store.sv ../../rtl/sched/msl_sched_store.sv
sched_chan.sv ../../rtl/sched/msl_sched_chan.sv
sched_power.sv ../../rtl/sched/msl_sched_power.sv
sched.sv ../../rtl/sched/msl_sched.sv
prop.sv msl_sched_prop_formal.sv
prop_issue.sv ../../rtl/sched/msl_sched_prop_issue.sv
formal.sv msl_sched_formal.sv
