[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top msl_sample_ring_formal -I include pkg.sv ram_1p.sv sample_ring.sv formal.sv
prep -top msl_sample_ring_formal

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
pkg.sv ../../rtl/msl_pkg.sv
ram_1p.sv ../../rtl/common/msl_ram_1p.sv
sample_ring.sv ../../rtl/ring/msl_sample_ring.sv
formal.sv msl_sample_ring_formal.sv
