# Sample FIFO, bounded, with free resets and clocks up to three times apart.
# bmc (depth 48, in CI) reaches, at the fastest ratios, the first read after both resets (step
# 33) and a read after a reset in the middle of a handshake (step 35), but not a handshake after
# a single-side reset of a running FIFO (steps 54 and 57), and no handshake at the slowest clocks.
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
slow

[options]
bmc: mode bmc
bmc: depth 48
gated: mode bmc
gated: depth 48
cover: mode cover
cover: depth 60
slow: mode bmc
slow: depth 140
multiclock on

[engines]
bmc: abc bmc3
gated: abc bmc3
cover: smtbmc yices
slow: abc bmc3

[script]
~gated: read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo --top msl_sync_reset -G WIDTH=13 -G DEPTH=4 -I include sync_bit.sv sync_reset.sv async_fifo.sv
gated: read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo --top msl_sync_reset -G WIDTH=13 -G DEPTH=4 -G RD_GATED=1 -I include sync_bit.sv sync_reset.sv async_fifo.sv
bmc: read_verilog -sv -formal formal.sv
gated: read_verilog -sv -formal -DGATED_READ formal.sv
cover: read_verilog -sv -formal formal.sv
slow: read_verilog -sv -formal -DSLOW_CLOCKS formal.sv
prep -top msl_async_fifo_formal

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
sync_bit.sv ../../rtl/common/msl_sync_bit.sv
sync_reset.sv ../../rtl/common/msl_sync_reset.sv
async_fifo.sv ../../rtl/common/msl_async_fifo.sv
formal.sv msl_async_fifo_formal.sv
