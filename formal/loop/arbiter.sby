# Loop-engine grant bound on the arbiter alone, with free requests. eight and sixtyfour prove it
# by induction at depth 2 on the potential checks in msl_loop_arbiter. cover reaches a wait of
# GrantBound - 1 at four channels, so the bound is tight and the proof is not vacuous.
[tasks]
eight default
sixtyfour default
cover default

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
plugin -i slang
eight: read_slang -D FORMAL -D SYNTHESIS --top msl_loop_arbiter_formal -G Channels=8 -I include msl_pkg.sv msl_loop_pkg.sv msl_loop_arbiter.sv msl_loop_arbiter_formal.sv
sixtyfour: read_slang -D FORMAL -D SYNTHESIS --top msl_loop_arbiter_formal -G Channels=64 -I include msl_pkg.sv msl_loop_pkg.sv msl_loop_arbiter.sv msl_loop_arbiter_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top msl_loop_arbiter_formal -G Channels=4 -I include msl_pkg.sv msl_loop_pkg.sv msl_loop_arbiter.sv msl_loop_arbiter_formal.sv
prep -top msl_loop_arbiter_formal

[files]
../../rtl/msl_pkg.sv
include/msl_assert.svh ../../rtl/include/msl_assert.svh
../../rtl/loop/msl_loop_pkg.sv
../../rtl/loop/msl_loop_arbiter.sv
msl_loop_arbiter_formal.sv
