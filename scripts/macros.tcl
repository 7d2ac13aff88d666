# Macro check of the loop engine: the mailboxes map to exactly one fakeram7_64x256 and no memory
yosys -import

read_slang -D SYNTHESIS -D MSL_ASAP7 --keep-hierarchy --top msl_loop_engine -f rtl/loop.f lint/fakeram.sv
hierarchy -check -top msl_loop_engine
yosys proc
flatten
opt_clean

tee -q -o $::env(MACRO_REPORT) select -list t:fakeram*
select -assert-count 1 t:fakeram* n:u_intake.u_mailbox.* %i
select -assert-count 1 t:fakeram7_64x256 n:u_intake.u_mailbox.* %i
select -assert-none t:\$mem* n:u_intake.u_mailbox.* %i
