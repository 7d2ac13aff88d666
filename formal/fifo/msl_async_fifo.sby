# Sample FIFO, bounded, with free clocks up to three times apart
[tasks]
bmc default
cover default
gated default gated_build
running_cover default running_start
fast_read
fast_write
slow
running running_start
running_gated running_start gated_build

[options]
bmc: mode bmc
bmc: depth 48
gated: mode bmc
gated: depth 48
cover: mode cover
cover: depth 64
running_cover: mode cover
running_cover: depth 40
fast_read: mode bmc
fast_read: depth 58
fast_write: mode bmc
fast_write: depth 58
slow: mode bmc
slow: depth 140
running: mode bmc
running: depth 32
running_gated: mode bmc
running_gated: depth 32
multiclock on

[engines]
bmc: abc bmc3
gated: abc bmc3
cover: smtbmc yices
running_cover: smtbmc yices
fast_read: abc bmc3
fast_write: abc bmc3
slow: abc bmc3
running: abc bmc3
running_gated: abc bmc3

[script]
~gated_build: read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo --top msl_sync_reset -G WIDTH=13 -G DEPTH=4 -I include sync_bit.sv sync_reset.sv async_fifo.sv
gated_build: read_slang -D FORMAL -D SYNTHESIS --top msl_async_fifo --top msl_sync_reset -G WIDTH=13 -G DEPTH=4 -G RD_GATED=1 -I include sync_bit.sv sync_reset.sv async_fifo.sv
bmc: read_verilog -sv -formal formal.sv
gated: read_verilog -sv -formal -DGATED_READ formal.sv
fast_read: read_verilog -sv -formal -DFAST_READ formal.sv
fast_write: read_verilog -sv -formal -DFAST_WRITE formal.sv
cover: read_verilog -sv -formal formal.sv
slow: read_verilog -sv -formal -DSLOW_CLOCKS formal.sv
running_cover: read_verilog -sv -formal -DRUNNING_START formal.sv
running: read_verilog -sv -formal -DRUNNING_START formal.sv
running_gated: read_verilog -sv -formal -DRUNNING_START -DGATED_READ formal.sv

# Running start
running_start: hierarchy -top msl_async_fifo_formal
running_start: proc
running_start: flatten

# The $past flops of the RTL checks start at any value. The one that holds the read reset
# starts at 0, which leaves the still check idle until the first read edge has loaded the
# others. The one-bit check of the write pointer has no such guard and is dropped. bmc and
# gated keep it.
running_start: setattr -set init 1'b0 w:u_dut.rd_rst_ni %co1:+[D] t:$dff %i %co1:+[Q] w:* %i
running_start: select -set gray_check w:u_dut.wr_gray_q %co1:+[D] t:$dff %i %co1:+[Q] w:* %i %co*:-$dff,$adff t:$check %i
running_start: chformal -remove @gray_check

# The harness sets the first state of the FIFO through these wires. Yosys has no hierarchical
# references, so they are joined to the flattened registers here. Use -nounset, because a
# plain connect -set also cuts the harness's own assignments that read the wire.
running_start: cd msl_async_fifo_formal
running_start: connect -nounset -set dut_wr_state u_dut.wr_state_q
running_start: connect -nounset -set dut_wr_count u_dut.wr_count_q
running_start: connect -nounset -set dut_ack u_dut.ack_q
running_start: connect -nounset -set dut_serve_count u_dut.serve_count_q
running_start: connect -nounset -set dut_wr_bin u_dut.wr_bin_q
running_start: connect -nounset -set dut_wr_gray u_dut.wr_gray_q
running_start: connect -nounset -set dut_req_stages u_dut.u_sync_req.stage_q
running_start: connect -nounset -set dut_rd_ptr_stages u_dut.u_sync_rd_ptr.stage_q
running_start: connect -nounset -set dut_wr_fresh u_dut.wr_fresh_q
running_start: connect -nounset -set dut_rd_state u_dut.rd_state_q
running_start: connect -nounset -set dut_rd_count u_dut.rd_count_q
running_start: connect -nounset -set dut_req u_dut.req_q
running_start: connect -nounset -set dut_base u_dut.base_q
running_start: connect -nounset -set dut_serve_base u_dut.serve_base_q
running_start: connect -nounset -set dut_rd_bin u_dut.rd_bin_q
running_start: connect -nounset -set dut_rd_gray u_dut.rd_gray_q
running_start: connect -nounset -set dut_ack_stages u_dut.u_sync_ack.stage_q
running_start: connect -nounset -set dut_wr_ptr_stages u_dut.u_sync_wr_ptr.stage_q
running_start: connect -nounset -set dut_rd_fresh u_dut.rd_fresh_q
running_start: connect -nounset -set wr_reset_stages u_wr_reset.stage_q
running_start: connect -nounset -set rd_reset_stages u_rd_reset.stage_q
running_start: connect -nounset -set dut_rd_up u_dut.rd_up_q
running_start: connect -nounset -set dut_rd_pop u_dut.rd_pop_q
running_start: connect -nounset -set dut_taken_bin u_dut.taken_bin_q
running_start: connect -nounset -set dut_taken_gray u_dut.taken_gray_q
running_start: connect -nounset -set dut_taken_stages u_dut.u_sync_taken.stage_q
running_start: connect -nounset -set dut_pushed u_dut.pushed_q
running_start: connect -nounset -set dut_closing u_dut.closing_q
running_start: connect -nounset -set dut_taken_reset_stages u_dut.taken_rst_q
running_start: cd ..

prep -top msl_async_fifo_formal

# 4 words of 13 bits, all ones
running_start: setparam -set INIT 52'hfffffffffffff t:$mem_v2

[files]
include/msl_assert.svh ../../rtl/include/msl_assert.svh
sync_bit.sv ../../rtl/common/msl_sync_bit.sv
sync_reset.sv ../../rtl/common/msl_sync_reset.sv
async_fifo.sv ../../rtl/common/msl_async_fifo.sv
formal.sv msl_async_fifo_formal.sv
