# Sample FIFO, bounded, with free resets and clocks up to three times apart.
# bmc (depth 48, in CI) reaches, at the fastest ratios, the first read after both resets (step
# 33) and a read after a reset in the middle of a handshake (step 35), but not a handshake after
# a single-side reset of a running FIFO (steps 54 and 57), and no handshake at the slowest clocks.
# The cover task (in CI) checks that all four cases stay reachable.
# fast_read and fast_write (depth 58, make formal-long) hold one clock at its fastest and leave
# the other free. The first read after the clear handshake that a reset of the other side of a
# running FIFO starts then comes at step 57 in both, so each checks that handshake to its end.
# With both clocks free it first completes at step 54, and a bmc3 run with free clocks had
# reached only step 50 after 21 minutes, each step taking about half as long again as the last.
# slow (depth 140, make formal-long) holds both clocks at their slowest, a 6-step period. It
# reaches the first read after both resets (step 104) and a read after a reset in the middle of
# a handshake (step 107), but not a handshake after a single-side reset.
# The cover task checks that the fast-ratio cases stay reachable.
# gated (depth 48, in CI) is bmc with RD_GATED set, the read side on a modelled clock gate that
# opens on its request or whenever the solver forces it.
[tasks]
bmc default
cover default
gated default
fast_read
fast_write
slow

[options]
bmc: mode bmc
bmc: depth 48
gated: mode bmc
gated: depth 48
cover: mode cover
cover: depth 60
fast_read: mode bmc
fast_read: depth 58
fast_write: mode bmc
fast_write: depth 58
slow: mode bmc
slow: depth 140
multiclock on

[engines]
bmc: abc bmc3
gated: abc bmc3
cover: smtbmc yices
fast_read: abc bmc3
fast_write: abc bmc3
slow: abc bmc3

[script]
~gated: read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo --top msl_sync_reset -G WIDTH=13 -G DEPTH=4 -I include sync_bit.sv sync_reset.sv async_fifo.sv
gated: read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo --top msl_sync_reset -G WIDTH=13 -G DEPTH=4 -G RD_GATED=1 -I include sync_bit.sv sync_reset.sv async_fifo.sv
bmc: read_verilog -sv -formal formal.sv
gated: read_verilog -sv -formal -DGATED_READ formal.sv
fast_read: read_verilog -sv -formal -DFAST_READ formal.sv
fast_write: read_verilog -sv -formal -DFAST_WRITE formal.sv
cover: read_verilog -sv -formal formal.sv
slow: read_verilog -sv -formal -DSLOW_CLOCKS formal.sv
prep -top msl_async_fifo_formal

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
sync_bit.sv ../../rtl/common/msl_sync_bit.sv
sync_reset.sv ../../rtl/common/msl_sync_reset.sv
async_fifo.sv ../../rtl/common/msl_async_fifo.sv
formal.sv msl_async_fifo_formal.sv
