# Yosys elaboration checks: no stray latch, no loop, no undriven or multiply driven net
yosys -import

set top $::env(ELAB_TOP)
set lists [split $::env(ELAB_LISTS) " "]

set args [list -D SYNTHESIS --keep-hierarchy --top $top]
foreach list $lists {
  lappend args -f $list
}
read_slang {*}$args

hierarchy -check -top $top
yosys proc
opt_clean

# Latches are allowed only inside the clock-gate wrapper
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u msl_clock_gate* %d

flatten
opt
check -assert
