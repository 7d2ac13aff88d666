+incdir+rtl/include
rtl/msl_pkg.sv
rtl/loop/msl_loop_pkg.sv
rtl/rs/msl_rs_pkg.sv
rtl/common/msl_mul32.sv
rtl/common/msl_ram_1p.sv
rtl/loop/msl_loop_rate_mul.sv
rtl/loop/msl_loop_mul16.sv
rtl/loop/msl_loop_divider.sv
rtl/loop/msl_loop_window.sv
rtl/loop/msl_loop_disc.sv
rtl/loop/msl_loop_lock.sv
rtl/loop/msl_loop_filter.sv
rtl/loop/msl_loop_delay.sv
rtl/loop/msl_loop_datapath.sv
rtl/loop/msl_loop_regs.sv
rtl/loop/msl_loop_arbiter.sv
rtl/loop/msl_loop_intake.sv
rtl/loop/msl_loop_state.sv
rtl/loop/msl_loop_chan_queue.sv
rtl/loop/msl_loop_chan.sv
rtl/loop/msl_loop_update.sv
rtl/loop/msl_loop_start.sv
rtl/loop/msl_loop_engine.sv
rtl/data/msl_data_pkg.sv
rtl/meas/msl_meas_latch.sv
rtl/meas/msl_meas_slots.sv
rtl/meas/msl_meas.sv
