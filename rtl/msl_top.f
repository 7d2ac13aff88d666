+incdir+rtl/include
rtl/msl_pkg.sv
rtl/host/msl_host_pkg.sv
rtl/common/msl_sync_bit.sv
rtl/common/msl_sync_reset.sv
rtl/common/msl_clock_gate.sv
rtl/common/msl_ram_1p.sv
rtl/common/msl_async_fifo.sv
rtl/common/msl_mul32.sv
rtl/rs/msl_rs_pkg.sv
rtl/fe/msl_fe_port.sv
rtl/fe/msl_fe_stats.sv
rtl/fe/msl_stream_monitor.sv
rtl/ring/msl_sample_ring.sv
rtl/sched/msl_sched_pkg.sv
rtl/sched/msl_sched_pick.sv
rtl/sched/msl_sched_prop_pkg.sv
rtl/sched/msl_sched_prop_div.sv
rtl/sched/msl_sched_prop.sv
rtl/sched/msl_sched_prop_issue.sv
rtl/sched/msl_sched_elig.sv
rtl/sched/msl_sched_job.sv
rtl/sched/msl_sched_store.sv
rtl/sched/msl_sched_chan.sv
rtl/sched/msl_sched_power.sv
rtl/sched/msl_sched.sv
rtl/lane/msl_lane_pkg.sv
rtl/lane/msl_code_mem.sv
rtl/lane/msl_code_gen.sv
rtl/lane/msl_carrier_nco.sv
rtl/lane/msl_lane_accum.sv
rtl/lane/msl_lane_front.sv
rtl/lane/msl_lane_datapath.sv
rtl/lane/msl_corr_lane.sv
rtl/loop/msl_loop_pkg.sv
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
rtl/data/msl_data_regs.sv
rtl/data/msl_data_place.sv
rtl/data/msl_data_step.sv
rtl/data/msl_data.sv
rtl/meas/msl_meas_wake.sv
rtl/meas/msl_meas_latch.sv
rtl/meas/msl_meas_slots.sv
rtl/meas/msl_meas.sv
rtl/acq/msl_acq_pkg.sv
rtl/acq/msl_acq_regs.sv
rtl/acq/msl_acq_ctrl.sv
rtl/acq/msl_acq_capture.sv
rtl/acq/msl_acq_decim.sv
rtl/acq/msl_acq_snapshot.sv
rtl/acq/msl_acq_code_fill.sv
rtl/acq/msl_acq_code_line.sv
rtl/acq/msl_acq_stream.sv
rtl/acq/msl_acq_rotator.sv
rtl/acq/msl_acq_corr.sv
rtl/acq/msl_acq_drain.sv
rtl/acq/msl_acq_max_table.sv
rtl/acq/msl_acq_scan.sv
rtl/acq/msl_acq_handoff.sv
rtl/acq/msl_acq.sv
rtl/acq/msl_acq_cm_arb.sv
rtl/host/msl_host_chan.sv
rtl/host/msl_host_regs.sv
rtl/host/msl_host_decode.sv
rtl/host/msl_host_front.sv
rtl/host/msl_host.sv
rtl/host/msl_dma_writer.sv
rtl/pwr/msl_pwr_pkg.sv
rtl/pwr/msl_pwr_regs.sv
rtl/pwr/msl_pwr_seq.sv
rtl/pwr/msl_pwr.sv
rtl/pwr/msl_clock_ctrl.sv
rtl/rs/msl_rate_switch.sv
rtl/msl_top.sv
