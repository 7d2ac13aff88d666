[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -D FORMAL -D SYNTHESIS --top msl_loop_engine -G NumChannels=4 -I include msl_pkg.sv msl_loop_pkg.sv msl_ram_1p.sv msl_loop_rate_mul.sv msl_loop_regs.sv msl_loop_arbiter.sv msl_loop_engine.sv
prep -top msl_loop_engine

[files]
../../rtl/msl_pkg.sv
include/msl_assert.svh ../../rtl/include/msl_assert.svh
../../rtl/loop/msl_loop_pkg.sv
../../rtl/common/msl_ram_1p.sv
../../rtl/loop/msl_loop_rate_mul.sv
../../rtl/loop/msl_loop_regs.sv
../../rtl/loop/msl_loop_arbiter.sv
../../rtl/loop/msl_loop_engine.sv
