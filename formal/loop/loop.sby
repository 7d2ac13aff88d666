# Loop-engine grant bound and pipeline occupancy, with the datapath as a 4-stage delay. four and
# eight prove every property at four and eight channels. sixteen (make formal-long) does the same
# at sixteen channels and took 623 s.
[tasks]
four default
eight default
sixteen

[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
four: read_slang -D FORMAL -D SYNTHESIS --top msl_loop_engine -G NumChannels=4 -I include msl_pkg.sv msl_loop_pkg.sv msl_ram_1p.sv msl_loop_rate_mul.sv msl_loop_regs.sv msl_loop_arbiter.sv msl_loop_intake.sv msl_loop_state.sv msl_loop_chan_queue.sv msl_loop_chan.sv msl_loop_update.sv msl_loop_start.sv msl_loop_engine.sv
eight: read_slang -D FORMAL -D SYNTHESIS --top msl_loop_engine -G NumChannels=8 -I include msl_pkg.sv msl_loop_pkg.sv msl_ram_1p.sv msl_loop_rate_mul.sv msl_loop_regs.sv msl_loop_arbiter.sv msl_loop_intake.sv msl_loop_state.sv msl_loop_chan_queue.sv msl_loop_chan.sv msl_loop_update.sv msl_loop_start.sv msl_loop_engine.sv
sixteen: read_slang -D FORMAL -D SYNTHESIS --top msl_loop_engine -G NumChannels=16 -I include msl_pkg.sv msl_loop_pkg.sv msl_ram_1p.sv msl_loop_rate_mul.sv msl_loop_regs.sv msl_loop_arbiter.sv msl_loop_intake.sv msl_loop_state.sv msl_loop_chan_queue.sv msl_loop_chan.sv msl_loop_update.sv msl_loop_start.sv msl_loop_engine.sv
prep -top msl_loop_engine
flatten
# No property reads the record, table or command data, so the outputs that carry them stop being
# ports and their logic drops out
delete -output w:rate_rd_data_o w:out_o w:ack_o w:cmd_o w:reg_rsp_o w:out_valid_o w:ack_valid_o w:cmd_valid_o w:reg_rsp_valid_o w:loss_of_lock_o w:busy_o w:rescale_ready_o w:start_ready_o
opt -full
opt_clean

[files]
../../rtl/msl_pkg.sv
include/msl_assert.svh ../../rtl/include/msl_assert.svh
../../rtl/loop/msl_loop_pkg.sv
../../rtl/common/msl_ram_1p.sv
../../rtl/loop/msl_loop_rate_mul.sv
../../rtl/loop/msl_loop_regs.sv
../../rtl/loop/msl_loop_arbiter.sv
../../rtl/loop/msl_loop_intake.sv
../../rtl/loop/msl_loop_state.sv
../../rtl/loop/msl_loop_chan_queue.sv
../../rtl/loop/msl_loop_chan.sv
../../rtl/loop/msl_loop_update.sv
../../rtl/loop/msl_loop_start.sv
../../rtl/loop/msl_loop_engine.sv
