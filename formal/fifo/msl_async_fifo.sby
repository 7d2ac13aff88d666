# Bounded check of the sample FIFO with free resets and clocks up to three times apart.
# Depth 48 runs in under four minutes with abc bmc3. At the fastest clock ratio it reaches the
# first read after both resets (step 33) and a read after a reset that lands in the middle of
# a handshake (step 35). It does not reach a handshake after a single-side reset of a running
# FIFO (steps 54 and 57). At the slowest clocks (a 6-step period on both sides) no handshake
# completes within it, because the first read comes at step 104 and the reset cases at 107 to
# 183. The cover task checks that the fast-ratio cases stay reachable.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 60
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo --top msl_sync_reset -G WIDTH=13 -G DEPTH=4 -I include sync_bit.sv sync_reset.sv async_fifo.sv
read_verilog -sv -formal formal.sv
prep -top msl_async_fifo_formal

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
sync_bit.sv ../../rtl/common/msl_sync_bit.sv
sync_reset.sv ../../rtl/common/msl_sync_reset.sv
async_fifo.sv ../../rtl/common/msl_async_fifo.sv
formal.sv msl_async_fifo_formal.sv
