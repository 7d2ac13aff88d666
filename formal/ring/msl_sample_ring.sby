[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 40
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
bmc: smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS --top msl_sample_ring_formal -I include pkg.sv ram_1p.sv sample_ring.sv formal.sv
prep -top msl_sample_ring_formal

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
pkg.sv ../../rtl/msl_pkg.sv
ram_1p.sv ../../rtl/common/msl_ram_1p.sv
sample_ring.sv ../../rtl/ring/msl_sample_ring.sv
formal.sv msl_sample_ring_formal.sv
