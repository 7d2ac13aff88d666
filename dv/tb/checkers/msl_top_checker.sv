// Top-level checker: loop update latency and the quiet rule of every gated unit
//
// We watch the units from outside, on the free-running core clock. While a unit's gate is shut,
// nothing may reach it that it would have to take on an edge, no strobe of the unit may be high,
// and its registered outputs keep their value into the next cycle. A few terms come from inside
// the units by hierarchical name in the bind, because no port carries them.
`include "msl_assert.svh"

/* verilator coverage_off */
module msl_top_checker
  import msl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    // Power controller
    input logic [NumPwrCounts-1:1] clk_en_i,
    input logic force_clocks_i,
    input mem_sleep_t mem_sleep_i,
    input mem_awake_t mem_settled_i,
    input logic mem_wake_req_i,
    input logic mem_awake_i,
    input logic wake_irq_i,
    input logic fe_enable_i,
    input pwr_sched_t pwr_sched_i,
    input logic pwr_on_i,
    input logic pwr_reg_en_i,
    input logic pwr_seq_en_i,
    // Host port
    input logic axil_awvalid_i,
    input logic axil_awready_i,
    input logic axil_wvalid_i,
    input logic axil_wready_i,
    input logic axil_bvalid_i,
    input logic axil_arvalid_i,
    input logic axil_arready_i,
    input logic [AxilDataW-1:0] axil_rdata_i,
    input logic axil_rvalid_i,
    input logic irq_i,
    input logic host_front_en_i,
    input logic host_win_en_i,
    input logic host_regs_en_i,
    input logic host_event_en_i,
    input logic [NumRegUnits-1:0] unit_req_valid_i,
    input logic [NumRegUnits-1:0] unit_rsp_valid_i,
    input unit_reg_rsp_t [NumRegUnits-1:0] unit_rsp_i,
    input fe_cfg_t fe_cfg_i,
    input logic fe_enable_cfg_i,
    input logic [31:0] rate_k_i,
    input logic [31:0] stall_limit_i,
    input logic [AgcWindowW-1:0] agc_window_i,
    input logic agc_restart_i,
    input logic stream_clear_i,
    input code_gen_cfg_t code_gen_cfg_i,
    input meas_cfg_t meas_cfg_i,
    input logic meas_enable_set_i,
    input logic start_valid_i,
    input logic stop_valid_i,
    input logic ol_valid_i,
    input logic cm_req_i,
    input logic settings_rd_valid_i,
    // Channel windows
    input logic chan_store_we_i,
    input logic chan_req_valid_i,
    input logic chan_rsp_valid_i,
    input logic [AxilDataW-1:0] chan_rd_data_i,
    input msl_host_pkg::win_start_t chan_start_i,
    input logic [NumChannels-1:0] chan_sel_i,
    input logic [NumChannels-1:0] chan_pending_i,
    input logic [NumChannels-1:0][EpochCountW-1:0] chan_pend_epoch_i,
    // Front end, ring and statistics
    input logic fe_core_clk_en_i,
    input logic fifo_rd_empty_i,
    input logic fifo_rd_served_i,
    input logic snap_request_i,
    input logic snap_ack_i,
    input logic fifo_clearing_i,
    input logic fifo_clear_start_i,
    input logic fe_word_valid_i,
    input logic [31:0] lost_count_i,
    input logic monitor_clk_en_i,
    input logic stall_event_i,
    input logic monitor_tick_i,
    input logic monitor_restart_i,
    input logic stream_break_i,
    input logic stream_break_pulse_i,
    input sample_index_t sample_index_i,
    input block_t write_block_i,
    input block_t stream_start_block_i,
    input logic word_strobe_i,
    input logic cap_req_i,
    input logic cap_valid_i,
    input logic lane_ring_req_i,
    input logic lane_ring_valid_i,
    input agc_stats_t agc_stats_i,
    input logic [31:0] agc_seq_i,
    input logic agc_done_i,
    // Rate switch
    input logic rs_clk_en_i,
    input logic rs_clearing_i,
    input logic rs_armed_i,
    input logic rs_commit_i,
    input logic rs_irq_i,
    input logic rs_fe_arm_i,
    input msl_rs_pkg::rs_target_t rs_fe_target_i,
    input rs_sched_t rs_sched_i,
    input msl_rs_pkg::rs_meas_t rs_meas_i,
    input logic [31:0] rs_rate_k_i,
    input logic [31:0] rs_period_int_i,
    input msl_rs_pkg::period_frac_t rs_period_frac_i,
    input logic sched_rs_done_i,
    // Scheduler and lane
    input logic sched_cmd_valid_i,
    input logic job_valid_i,
    input logic wb_valid_i,
    input logic rec_valid_i,
    input epoch_rec_t rec_i,
    input logic slot_valid_i,
    input logic spacing_refused_i,
    input logic lane_cm_req_i,
    input chan_status_t [NumChannels-1:0] chan_status_i,
    input logic [NumChannels-1:0] chan_active_i,
    input logic [NumChannels-1:0] chan_stopped_i,
    input logic start_refused_i,
    input logic rescale_valid_i,
    // Loop engine and data extraction
    input logic ack_valid_i,
    input epoch_ack_t ack_i,
    input logic loop_out_valid_i,
    input epoch_out_t loop_out_i,
    input logic loss_of_lock_i,
    input logic bit_sync_valid_i,
    input logic data_valid_i,
    input logic nav_valid_i,
    input logic frame_sync_i,
    input logic frame_loss_i,
    input logic [NumChannels-1:0][msl_host_pkg::ChanDataW-1:0] chan_data_i,
    // Measurements
    input logic latch_valid_i,
    input sample_index_t latch_sample_i,
    input sample_index_t latch_after_i,
    input latch_id_t latch_id_i,
    input logic meas_rec_valid_i,
    input record_t meas_rec_i,
    input latch_seq_t meas_done_seq_i,
    input logic [LatchDoneCountW-1:0] meas_done_count_i,
    input logic meas_done_i,
    // Acquisition
    input logic acq_cm_ack_i,
    input logic acq_handoff_valid_i,
    input logic acq_handoff_ready_i,
    input logic acq_handoff_done_i,
    input logic acq_done_i,
    // Record writer
    input msl_host_pkg::dma_ring_ctrl_t ring_ctrl_i,
    input msl_host_pkg::dma_ring_status_t ring_status_i,
    input logic [AxiIdW-1:0] axi_awid_i,
    input logic [AxiAddrW-1:0] axi_awaddr_i,
    input logic axi_awvalid_i,
    input logic [AxiDataW-1:0] axi_wdata_i,
    input logic axi_wlast_i,
    input logic axi_wvalid_i,
    input logic axi_bvalid_i,
    input logic axi_bready_i
);

  // Loop update latency
  // Every loop update lands within one code period of its record: the acknowledgement comes
  // before the sample index has moved CODE_LENGTH * 2^32 / code_inc samples past the posting.
  logic          [NumChannels-1:0] posted_q;
  sample_index_t [NumChannels-1:0] posted_index_q;
  logic          [           63:0] ack_elapsed;
  logic          [           63:0] ack_span;
  logic          [           63:0] code_period;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (rec_valid_i && (rec_i.chan == chan_t'(c)) && (rec_i.gen == chan_status_i[c].gen)) begin
          posted_q[c]       <= 1'b1;
          posted_index_q[c] <= sample_index_i;
        end else if (ack_valid_i && (ack_i.chan == chan_t'(c))) begin
          posted_q[c] <= 1'b0;
        end
      end
    end
  end

  assign ack_elapsed = sample_index_i - posted_index_q[ack_i.chan];
  assign ack_span    = ack_elapsed * 64'(loop_out_i.loop.rates.code_inc);
  assign code_period = 64'(code_gen_cfg_i.length) << 32;

  `MSL_ASSERT(LoopUpdateWithinCodePeriod,
              ack_valid_i && posted_q[ack_i.chan] |-> ack_span < code_period, clk_i, rst_ni)

  // Strobes of the lane, measurement unit and record writer
  `MSL_ASSERT(LaneIdleWithoutJob,
              !clk_en_i[PwrLane] |-> !wb_valid_i && !rec_valid_i && !slot_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(MeasQuietWhenGated, !clk_en_i[PwrMeas] |-> !meas_rec_valid_i && !meas_done_i, clk_i,
              rst_ni)
  `MSL_ASSERT(
      DmaQuietWhenGated,
      !clk_en_i[PwrDma] |-> !ring_status_i.full && !ring_status_i.error && !axi_awvalid_i && !axi_wvalid_i,
      clk_i, rst_ni)

  // Record writer and measurement unit behind their gates
  // Levels that the units only sample when they run (ring configuration, read indices, sample
  // index, channel status) are left out, and so is test mode, which forces every gate open.
  logic block_first_word;
  logic dma_arrivals;
  logic meas_arrivals;

  assign block_first_word = word_strobe_i && (sample_index_i[SampleInWordW+:WordInBlockW] == '0);
  assign dma_arrivals = data_valid_i || meas_rec_valid_i || nav_valid_i || axi_bvalid_i
      || (ring_ctrl_i.sync != '0) || (ring_ctrl_i.restart != '0) || (ring_ctrl_i.drops_clear != '0);
  assign meas_arrivals = slot_valid_i || data_valid_i || meas_enable_set_i || rs_meas_i.go
      || block_first_word;

  `MSL_ASSERT(DmaQuietWhenClosed, !clk_en_i[PwrDma] && !test_mode_i |-> !dma_arrivals ##1 $stable
                                  ({axi_awid_i, axi_awaddr_i, axi_awvalid_i, axi_wdata_i,
                                    axi_wlast_i, axi_wvalid_i, axi_bready_i, ring_status_i}),
              clk_i, rst_ni)
  `MSL_ASSERT(DmaReadyOnlyWhenOpen, axi_bready_i |-> clk_en_i[PwrDma], clk_i, rst_ni)
  `MSL_ASSERT(MeasQuietWhenClosed,
              !clk_en_i[PwrMeas] && !test_mode_i |-> !meas_arrivals ##1 $stable
              ({latch_valid_i, latch_sample_i, latch_after_i, latch_id_i, meas_rec_valid_i,
                meas_rec_i, meas_done_seq_i, meas_done_count_i, meas_done_i}), clk_i, rst_ni)

  // Front-end core side, stream monitor and rate switch
  // These units form their own enables. While a gate is shut, nothing arrives that would move
  // its unit, and the unit's outputs hold unless the gate was open in the cycle before.
  typedef struct packed {
    logic                     fe_arm;
    msl_rs_pkg::rs_target_t   fe_target;
    rs_sched_t                sched;
    msl_rs_pkg::rs_meas_t     meas;
    logic [31:0]              rate_k;
    logic [31:0]              period_int;
    msl_rs_pkg::period_frac_t period_frac;
  } rs_outputs_t;

  logic               fe_core_arrivals;
  logic               monitor_arrivals;
  logic               rs_arrivals;
  rs_outputs_t        rs_outputs;
  logic               fe_core_clk_en_q;
  logic               monitor_clk_en_q;
  logic               rs_clk_en_q;
  logic        [31:0] lost_count_q;
  logic               stream_break_q;
  rs_outputs_t        rs_outputs_q;
  logic               fe_core_held;
  logic               monitor_held;
  logic               rs_held;
  logic               fe_core_quiet;
  logic               rs_quiet;

  assign fe_core_arrivals = !fifo_rd_empty_i || !fifo_rd_served_i || (snap_request_i != snap_ack_i)
      || fifo_clearing_i;
  assign monitor_arrivals = fifo_clear_start_i || stream_clear_i || stall_event_i
      || monitor_tick_i || monitor_restart_i;
  assign rs_arrivals = unit_req_valid_i[UnitRateSwitch] || (rs_armed_i && stream_break_pulse_i)
      || (rs_sched_i.go && sched_rs_done_i) || (fifo_clearing_i != rs_clearing_i)
      || (rs_armed_i && !rs_sched_i.go);
  assign rs_outputs = '{
          fe_arm: rs_fe_arm_i,
          fe_target: rs_fe_target_i,
          sched: rs_sched_i,
          meas: rs_meas_i,
          rate_k: rs_rate_k_i,
          period_int: rs_period_int_i,
          period_frac: rs_period_frac_i
      };

  // Copies from the last edge
  always_ff @(posedge clk_i) begin
    fe_core_clk_en_q <= fe_core_clk_en_i;
    monitor_clk_en_q <= monitor_clk_en_i;
    rs_clk_en_q      <= rs_clk_en_i;
    lost_count_q     <= lost_count_i;
    stream_break_q   <= stream_break_i;
    rs_outputs_q     <= rs_outputs;
  end

  assign fe_core_held = fe_core_clk_en_q || (lost_count_i == lost_count_q);
  assign monitor_held = monitor_clk_en_q || (stream_break_i == stream_break_q);
  assign rs_held = rs_clk_en_q || (rs_outputs == rs_outputs_q);
  assign fe_core_quiet = !fe_core_arrivals && !fe_word_valid_i && !fifo_clear_start_i
      && fe_core_held;
  assign rs_quiet = !rs_arrivals && !unit_rsp_valid_i[UnitRateSwitch] && !rs_commit_i && !rs_irq_i
      && rs_held;

  `MSL_ASSERT(FeCoreQuietWhenGated, !fe_core_clk_en_i |-> fe_core_quiet, clk_i, rst_ni)
  `MSL_ASSERT(MonitorQuietWhenGated,
              !monitor_clk_en_i |-> !monitor_arrivals && !stream_break_pulse_i && monitor_held,
              clk_i, rst_ni)
  `MSL_ASSERT(RateSwitchQuietWhenGated, !rs_clk_en_i |-> rs_quiet, clk_i, rst_ni)

  // Gated units
  // While a gate is shut, no event or request reaches the unit unless it is held for a later
  // edge, no strobe of the unit is high, and the unit's registered outputs keep their value into
  // the next cycle. Outputs that a unit forms from its inputs (the scheduler's asleep and done
  // levels, the busy levels) are left out, because they may move with those inputs.
  logic acq_arrivals;
  logic loop_quiet;
  logic data_quiet;
  logic sched_quiet;
  logic ring_quiet;
  logic host_front_arrivals;
  logic host_events;

  assign acq_arrivals = unit_req_valid_i[UnitAcq] || acq_cm_ack_i || cap_valid_i
      || acq_handoff_done_i || (acq_handoff_valid_i && acq_handoff_ready_i);
  assign loop_quiet = !ack_valid_i && !loop_out_valid_i && !sched_cmd_valid_i && !loss_of_lock_i
      && !unit_rsp_valid_i[UnitLoop] && !rec_valid_i && !start_valid_i && !ol_valid_i
      && !bit_sync_valid_i && !unit_req_valid_i[UnitLoop] && !rescale_valid_i && !rs_commit_i;
  assign data_quiet = !data_valid_i && !nav_valid_i && !bit_sync_valid_i && !frame_sync_i
      && !frame_loss_i && !unit_rsp_valid_i[UnitData] && !loop_out_valid_i
      && !unit_req_valid_i[UnitData];
  assign sched_quiet = !sched_cmd_valid_i && !stop_valid_i && !wb_valid_i && !rec_valid_i
      && !ack_valid_i && !spacing_refused_i && !stream_break_pulse_i && !job_valid_i
      && !rescale_valid_i;
  assign ring_quiet = !fe_word_valid_i && !word_strobe_i && !cap_req_i && !lane_ring_req_i
      && !cap_valid_i && !lane_ring_valid_i;
  assign host_front_arrivals = axil_awvalid_i || axil_wvalid_i || axil_arvalid_i
      || acq_handoff_valid_i || (unit_rsp_valid_i != '0);
  assign host_events = (chan_stopped_i != '0) || stream_break_pulse_i || meas_done_i
      || ring_status_i.full || ring_status_i.error || agc_done_i || acq_done_i || loss_of_lock_i
      || start_refused_i || frame_sync_i || frame_loss_i || rs_irq_i || wake_irq_i;

  `MSL_ASSERT(
      LaneGated,
      !clk_en_i[PwrLane] |-> !job_valid_i && !lane_cm_req_i && !lane_ring_valid_i ##1 $stable
      ({wb_valid_i, rec_valid_i, slot_valid_i, spacing_refused_i}), clk_i, rst_ni)
  `MSL_ASSERT(AcqGated, !clk_en_i[PwrAcq] |-> !acq_arrivals ##1 $stable
                        ({unit_rsp_valid_i[UnitAcq], acq_done_i, acq_handoff_valid_i}), clk_i,
              rst_ni)
  `MSL_ASSERT(LoopGated, !clk_en_i[PwrLoop] |-> loop_quiet ##1 $stable
                         ({ack_valid_i, loop_out_valid_i, sched_cmd_valid_i, loss_of_lock_i,
                           unit_rsp_valid_i[UnitLoop]}), clk_i, rst_ni)
  `MSL_ASSERT(DataGated, !clk_en_i[PwrData] |-> data_quiet ##1 $stable
                         ({data_valid_i, nav_valid_i, bit_sync_valid_i, frame_sync_i, frame_loss_i,
                           unit_rsp_valid_i[UnitData], chan_data_i}), clk_i, rst_ni)
  `MSL_ASSERT(SchedGated, !clk_en_i[PwrSched] |-> sched_quiet ##1 $stable
                          ({job_valid_i, chan_status_i, chan_active_i, chan_stopped_i,
                            start_refused_i, rescale_valid_i}), clk_i, rst_ni)
  `MSL_ASSERT(RingGated, !clk_en_i[PwrRing] |-> ring_quiet ##1 $stable
                         ({sample_index_i, write_block_i, stream_start_block_i, word_strobe_i,
                           cap_valid_i, lane_ring_valid_i}), clk_i, rst_ni)
  `MSL_ASSERT(FeStatsGated,
              !clk_en_i[PwrFeCore] |-> !word_strobe_i && !agc_restart_i && !agc_done_i ##1 $stable
              ({agc_stats_i, agc_seq_i, agc_done_i}), clk_i, rst_ni)
  `MSL_ASSERT(HostChanGated, !clk_en_i[PwrHostChan] |-> !chan_store_we_i && !ack_valid_i ##1 $stable
                             ({chan_sel_i, chan_pending_i, chan_pend_epoch_i}), clk_i, rst_ni)

  // The window RAM's port is gated, so the spacing of the scheduler's reads is checked here
  `MSL_ASSERT(SettingsReadApart, settings_rd_valid_i |=> !settings_rd_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(WindowPortGated,
              !host_win_en_i |-> !settings_rd_valid_i && !chan_req_valid_i ##1 $stable
              ({chan_rsp_valid_i, chan_rd_data_i, chan_start_i}), clk_i, rst_ni)

  // Power controller registers, sequencer and host front, registers and events
  `MSL_ASSERT(PwrRegsGated, !pwr_reg_en_i |-> !unit_req_valid_i[UnitPower] ##1 $stable
                            ({unit_rsp_valid_i[UnitPower], unit_rsp_i[UnitPower], force_clocks_i}),
              clk_i, rst_ni)
  `MSL_ASSERT(PwrSeqGated, !pwr_seq_en_i |-> !mem_wake_req_i ##1 $stable
                           ({fe_enable_i, pwr_sched_i, mem_sleep_i, mem_settled_i, mem_awake_i,
                             wake_irq_i, pwr_on_i}), clk_i, rst_ni)
  `MSL_ASSERT(HostFrontGated, !host_front_en_i |-> !host_front_arrivals ##1 $stable
                              ({axil_awready_i, axil_wready_i, axil_arready_i, axil_bvalid_i,
                                axil_rvalid_i, axil_rdata_i, unit_req_valid_i, start_valid_i,
                                stop_valid_i, ol_valid_i, cm_req_i, mem_wake_req_i,
                                acq_handoff_done_i}), clk_i, rst_ni)
  `MSL_ASSERT(HostRegsGated, !host_regs_en_i |-> !rs_commit_i ##1 $stable
                             ({fe_cfg_i, fe_enable_cfg_i, rate_k_i, stall_limit_i, agc_window_i,
                               agc_restart_i, stream_clear_i, code_gen_cfg_i, meas_cfg_i,
                               meas_enable_set_i, ring_ctrl_i}), clk_i, rst_ni)
  `MSL_ASSERT(HostEventsGated, !host_event_en_i |-> !host_events ##1 $stable(irq_i), clk_i, rst_ni)

endmodule
/* verilator coverage_on */
