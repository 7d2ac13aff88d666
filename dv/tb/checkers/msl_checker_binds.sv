// Checkers bound into the RTL of the top-level testbench

bind msl_async_fifo msl_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .wr_clk_i     (wr_clk_i),
    .wr_rst_ni    (wr_rst_ni),
    .wr_valid_i   (wr_valid_i),
    .wr_ready_i   (wr_ready_o),
    .wr_data_i    (wr_data_i),
    .wr_ptr_i     (wr_bin_q),
    .wr_clearing_i(wr_clearing_o),
    .rd_clk_i     (rd_clk_i),
    .rd_rst_ni    (rd_rst_ni),
    .rd_valid_i   (rd_valid_o),
    .rd_ready_i   (rd_ready_i),
    .rd_data_i    (rd_data_o),
    .rd_ptr_i     (rd_bin_q),
    .rd_clearing_i(rd_clearing_o)
);

bind msl_top msl_ring_read_checker u_ring_read_checker (
    .clk_i        (ring_clk),
    .rst_ni       (core_rst_n),
    .write_i      (u_sample_ring.ram_write),
    .write_addr_i (u_sample_ring.pointer_base),
    .write_index_i(u_sample_ring.index_base),
    .write_word_i (u_sample_ring.word_q),
    .index_i      (sample_index),
    .lane_gnt_i   (lane_ring_gnt),
    .lane_addr_i  (lane_ring_addr),
    .lane_block_i (u_corr_lane.u_front.job_q.block),
    .lane_count_i (u_corr_lane.u_front.req_count_q),
    .lane_valid_i (lane_ring_valid),
    .lane_data_i  (lane_ring_data),
    .cap_gnt_i    (cap_gnt),
    .cap_addr_i   (cap_addr),
    .cap_word_i   (u_acq.u_capture.word_q),
    .cap_valid_i  (cap_valid),
    .cap_data_i   (cap_data)
);

bind msl_top msl_sched_lane_checker u_sched_lane_checker (
    .clk_i      (core_clk_i),
    .rst_ni     (core_rst_n),
    .lane_clk_i (lane_clk),
    .sched_clk_i(sched_clk),
    .job_valid_i(job_valid),
    .job_ready_i(job_ready),
    .job_i      (job),
    .wb_valid_i (wb_valid),
    .wb_i       (wb),
    .in_flight_i(u_sched.in_flight_q),
    .status_i   (chan_status),
    .pwr_i      (pwr_sched),
    .rs_i       (rs_sched),
    .rs_done_i  (sched_rs_done),
    .break_i    (stream_break_pulse),
    .mem_sleep_i(mem_sleep.track),
    .asleep_i   (sched_asleep)
);

bind msl_loop_engine msl_loop_record_checker #(
    .NumChannels(NumChannels)
) u_loop_record_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rec_current_i (rec_current),
    .rec_i         (rec_i),
    .status_i      (status_i),
    .pending_i     (pending),
    .busy_i        (busy),
    .intake_valid_i(intake_valid),
    .intake_index_i(intake_index)
);
