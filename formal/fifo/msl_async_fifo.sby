# Unbounded proof by PDR. The harness lets either clock run up to three times faster than
# the other and lets either reset pin drop at any step for any length.
[tasks]
prove

[options]
prove: mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo_formal -I include sync_bit.sv sync_reset.sv async_fifo.sv formal.sv
prep -top msl_async_fifo_formal

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
sync_bit.sv ../../rtl/common/msl_sync_bit.sv
sync_reset.sv ../../rtl/common/msl_sync_reset.sv
async_fifo.sv ../../rtl/common/msl_async_fifo.sv
formal.sv msl_async_fifo_formal.sv
