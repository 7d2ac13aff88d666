`include "msl_assert.svh"

// Mesolite-GNSS baseband top level
//
// Samples enter on the sample clock, cross the asynchronous FIFO into the ring, and a
// single gated correlator lane works through the ring one block at a time for the channel
// the scheduler picks. The loop engine acknowledges epoch records and owns the rate
// table, data extraction adds the navigation fields, and records leave through the DMA writer.
// This module only connects the units. Clock gates, clock requests and the core reset
// synchronizer are in msl_clock_ctrl, and the testbench binds in the checks that watch the units.
module msl_top
  import msl_pkg::*;
(
    // Front end
    input  logic                   fe_clk_i,
    input  logic                   fe_rst_ni,
    input  logic [      SlotW-1:0] fe_data_i,
    input  logic                   fe_valid_i,
    input  logic                   fe_blank_i,
    output logic                   fe_enable_o,
    output logic                   fe_rate_switch_o,
    // Core
    input  logic                   core_clk_i,
    input  logic                   core_rst_ni,
    input  logic                   test_mode_i,
    output logic                   irq_o,
    // AXI4-Lite slave
    input  logic [  AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [  AxilDataW-1:0] s_axil_wdata_i,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    output logic [            1:0] s_axil_bresp_o,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    input  logic [  AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    output logic [  AxilDataW-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    // AXI4 write master
    output logic [     AxiIdW-1:0] m_axi_awid_o,
    output logic [   AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic                   m_axi_awlock_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [   AxiDataW-1:0] m_axi_wdata_o,
    output logic [ AxiDataW/8-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    input  logic [     AxiIdW-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o
);

  // Core reset
  logic                                              core_rst_n;

  // Power control
  logic                           [NumPwrCounts-1:1] clk_req;
  logic                           [NumPwrCounts-1:1] clk_en;
  logic                                              force_clocks;
  mem_sleep_t                                        mem_sleep;
  mem_awake_t                                        mem_settled;
  logic                                              mem_wake_req;
  logic                                              mem_awake;
  logic                                              ring_write_hold;
  logic                                              wake_irq;
  logic                                              acq_busy;
  logic                                              clk_force;
  logic                                              ring_write_enable;
  logic                                              units_idle;

  // Clock requests formed in the units
  logic                                              ring_clk_req;
  logic                                              fe_stats_clk_req;
  logic                                              sched_clk_req;
  logic                                              acq_clk_req;
  logic                                              host_chan_clk_req;

  // Rate switch hooks
  rs_host_t                                          rs_host;

  // Register outputs
  host_cfg_t                                         host_cfg;
  logic                                              settings_rd_valid;
  chan_t                                             settings_rd_chan;
  chan_settings_t                                    settings_rd_data;
  host_loop_t                                        host_loop;
  logic                                              start_ready;
  logic                                              stop_valid;
  chan_t                                             stop_chan;
  meas_cfg_t                                         meas_cfg;
  logic                                              meas_enable_set;
  cm_req_t                                           host_cm_req;
  logic                                              cm_ack;
  logic                           [CodeMemWordW-1:0] cm_rdata;
  msl_host_pkg::dma_ring_ctrl_t                      dma_ring_ctrl;
  msl_host_pkg::dma_ring_status_t                    dma_ring_status;

  // Front end and ring
  ring_word_write_t                                  fe_word;
  logic                                              fifo_clearing;
  logic                                              fifo_clear_start;
  logic                           [            31:0] lost_count;
  sample_index_t                                     sample_index;
  block_t                                            write_block;
  block_t                                            stream_start_block;
  logic                                              word_strobe;
  ring_word_t                                        word_written;
  logic                                              stream_break;
  logic                                              stream_break_pulse;
  agc_report_t                                       agc;
  logic                                              fe_core_clk_en;
  msl_rs_pkg::rs_fe_arm_t                            rs_fe_arm;
  msl_rs_pkg::rs_event_e                             rs_fe_event;

  msl_fe_port u_fe_port (
      .fe_clk_i        (fe_clk_i),
      .fe_rst_ni       (fe_rst_ni),
      .fe_data_i       (fe_data_i),
      .fe_valid_i      (fe_valid_i),
      .fe_blank_i      (fe_blank_i),
      .fe_rate_switch_o(fe_rate_switch_o),
      .clk_i           (core_clk_i),
      .rst_ni          (core_rst_n),
      .test_mode_i     (test_mode_i),
      .clk_force_i     (clk_force),
      .clk_en_o        (fe_core_clk_en),
      .cfg_i           (host_cfg.fe),
      .word_o          (fe_word),
      .clearing_o      (fifo_clearing),
      .clear_start_o   (fifo_clear_start),
      .lost_count_o    (lost_count),
      .rs_arm_i        (rs_fe_arm),
      .rs_event_o      (rs_fe_event)
  );

  // Acquisition capture port
  ring_read_req_t cap_req;
  ring_read_rsp_t cap_rsp;

  // Lane ring port
  ring_read_req_t lane_ring_req;
  ring_read_rsp_t lane_ring_rsp;

  // Ring clock
  logic           ring_clk;

  msl_sample_ring u_sample_ring (
      .clk_i               (ring_clk),
      .rst_ni              (core_rst_n),
      .sleep_i             (mem_sleep.ring),
      .awake_i             (mem_settled.ring),
      .clk_req_o           (ring_clk_req),
      .write_enable_i      (ring_write_enable),
      .word_i              (fe_word),
      .clearing_i          (fifo_clearing),
      .sample_index_o      (sample_index),
      .write_block_o       (write_block),
      .stream_start_block_o(stream_start_block),
      .word_strobe_o       (word_strobe),
      .word_written_o      (word_written),
      .cap_req_i           (cap_req),
      .cap_rsp_o           (cap_rsp),
      .lane_req_i          (lane_ring_req),
      .lane_rsp_o          (lane_ring_rsp)
  );

  // AGC statistics clock
  logic fe_stats_clk;

  msl_fe_stats u_fe_stats (
      .clk_i        (fe_stats_clk),
      .rst_ni       (core_rst_n),
      .word_strobe_i(word_strobe),
      .word_i       (word_written),
      .window_i     (host_cfg.agc_window),
      .restart_i    (host_cfg.agc_restart),
      .report_o     (agc),
      .clk_req_o    (fe_stats_clk_req)
  );

  logic monitor_clk_en;

  msl_stream_monitor u_stream_monitor (
      .clk_i         (core_clk_i),
      .rst_ni        (core_rst_n),
      .test_mode_i   (test_mode_i),
      .clk_force_i   (clk_force),
      .clk_en_o      (monitor_clk_en),
      .clear_start_i (fifo_clear_start),
      .word_strobe_i (word_strobe),
      .fe_enable_i   (fe_enable_o),
      .stall_limit_i (host_cfg.stall_limit),
      .host_clear_i  (host_cfg.stream_clear),
      .stream_break_o(stream_break),
      .break_o       (stream_break_pulse)
  );

  // Code memory, shared by the host window and the acquisition code fill
  cm_req_t                    lane_cm_req;
  logic                       lane_cm_ack;
  logic                       acq_cm_req;
  logic    [CodeMemAddrW-1:0] acq_cm_addr;
  logic                       acq_cm_ack;

  msl_acq_cm_arb u_cm_arb (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_n),
      .test_mode_i(test_mode_i),
      .clk_force_i(clk_force),
      .host_req_i (host_cm_req),
      .host_ack_o (cm_ack),
      .acq_req_i  (acq_cm_req),
      .acq_addr_i (acq_cm_addr),
      .acq_ack_o  (acq_cm_ack),
      .cm_req_o   (lane_cm_req),
      .cm_ack_i   (lane_cm_ack)
  );

  // Scheduler, lane and loop engine
  sched_cmd_write_t sched_cmd;
  logic             sched_cmd_ready;
  chan_t            rate_rd_chan;
  rates_t           rate_rd_data;
  lane_job_write_t  job;
  logic             job_ready;
  lane_wb_write_t   wb;
  lane_rec_write_t  rec;
  spacing_refusal_t spacing_refused;
  epoch_ack_write_t ack;
  sched_status_t    sched_status;
  meas_latch_t                        latch;
  meas_hold_t       [NumChannels-1:0] meas_hold;
  meas_slot_write_t slot;
  logic             lane_busy;
  loop_out_write_t  out;

  // Scheduler side of the duty cycle and the rate switch
  pwr_sched_t       pwr_sched;
  rs_sched_t        rs_sched;
  logic             pwr_on;
  logic             sched_asleep;
  logic             sched_prop_done;
  logic             sched_ring_wake;
  logic             sched_rs_done;
  rescale_write_t   rescale;
  logic             rescale_ready;

  // Scheduler clock
  logic             sched_clk;

  msl_sched u_sched (
      .clk_i                 (sched_clk),
      .rst_ni                (core_rst_n),
      .write_block_i         (write_block),
      .stream_start_block_i  (stream_start_block),
      .stream_break_i        (stream_break),
      .break_i               (stream_break_pulse),
      .code_length_i         (host_cfg.code_gen.length),
      .cmd_valid_i           (sched_cmd.valid),
      .cmd_ready_o           (sched_cmd_ready),
      .cmd_i                 (sched_cmd.cmd),
      .stop_valid_i          (stop_valid),
      .stop_chan_i           (stop_chan),
      .set_rd_valid_o        (settings_rd_valid),
      .set_rd_chan_o         (settings_rd_chan),
      .set_rd_data_i         (settings_rd_data),
      .rate_rd_chan_o        (rate_rd_chan),
      .rate_rd_data_i        (rate_rd_data),
      .job_valid_o           (job.valid),
      .job_ready_i           (job_ready),
      .job_o                 (job.job),
      .wb_valid_i            (wb.valid),
      .wb_i                  (wb.wb),
      .rec_valid_i           (rec.valid),
      .rec_i                 (rec.rec),
      .spacing_refused_i     (spacing_refused.valid),
      .spacing_refused_chan_i(spacing_refused.chan),
      .ack_valid_i           (ack.valid),
      .ack_i                 (ack.ack),
      .status_o              (sched_status.status),
      .active_o              (sched_status.active),
      .stopped_o             (sched_status.stopped),
      .refused_o             (sched_status.refused),
      .pwr_i                 (pwr_sched),
      .asleep_o              (sched_asleep),
      .prop_done_o           (sched_prop_done),
      .ring_wake_o           (sched_ring_wake),
      .mem_sleep_i           (mem_sleep.track),
      .awake_i               (mem_settled.track),
      .clk_req_o             (sched_clk_req),
      .rs_i                  (rs_sched),
      .rs_done_o             (sched_rs_done),
      .rescale_valid_o       (rescale.valid),
      .rescale_ready_i       (rescale_ready),
      .rescale_o             (rescale.req)
  );

  // Lane clock
  logic lane_clk;

  msl_corr_lane u_corr_lane (
      .clk_i            (lane_clk),
      .rst_ni           (core_rst_n),
      .mem_sleep_i      (mem_sleep.track),
      .format_i         (host_cfg.fe.format),
      .code_gen_cfg_i   (host_cfg.code_gen),
      .job_i            (job),
      .job_ready_o      (job_ready),
      .ring_req_o       (lane_ring_req),
      .ring_rsp_i       (lane_ring_rsp),
      .wb_o             (wb),
      .rec_o            (rec),
      .latch_i          (latch),
      .hold_i           (meas_hold),
      .slot_o           (slot),
      .spacing_refused_o(spacing_refused),
      .busy_o           (lane_busy),
      .cm_req_i         (lane_cm_req),
      .cm_ack_o         (lane_cm_ack),
      .cm_rdata_o       (cm_rdata)
  );

  // Unit register ports
  logic          [NumRegUnits-1:0] unit_req_valid;
  unit_reg_req_t                   unit_req;
  logic          [NumRegUnits-1:0] unit_rsp_valid;
  unit_reg_rsp_t [NumRegUnits-1:0] unit_rsp;

  assign unit_rsp_valid[UnitNone] = 1'b0;
  assign unit_rsp[UnitNone]       = '0;

  // Rate switch
  msl_rs_pkg::rs_meas_t rs_meas;

  logic                 rs_clk_en;

  msl_rate_switch u_rate_switch (
      .clk_i               (core_clk_i),
      .rst_ni              (core_rst_n),
      .test_mode_i         (test_mode_i),
      .clk_force_i         (clk_force),
      .clk_en_o            (rs_clk_en),
      .reg_req_valid_i     (unit_req_valid[UnitRateSwitch]),
      .reg_req_i           (unit_req),
      .reg_rsp_valid_o     (unit_rsp_valid[UnitRateSwitch]),
      .reg_rsp_o           (unit_rsp[UnitRateSwitch]),
      .write_block_i       (write_block),
      .stream_start_block_i(stream_start_block),
      .clearing_i          (fifo_clearing),
      .stream_break_i      (stream_break_pulse),
      .pwr_on_i            (pwr_on),
      .acq_busy_i          (acq_busy),
      .fe_arm_o            (rs_fe_arm),
      .fe_event_i          (rs_fe_event),
      .sched_o             (rs_sched),
      .sched_done_i        (sched_rs_done),
      .host_o              (rs_host),
      .meas_o              (rs_meas)
  );

  // Loss of lock to the host, and bit sync from data extraction
  logic                        loss_of_lock;
  logic                        bit_sync_valid;
  bit_sync_t                   bit_sync;
  logic      [NumChannels-1:0] data_in_flight;

  // Loop engine clock and busy level
  logic                        loop_busy;
  logic                        loop_clk;

  msl_loop_engine u_loop_engine (
      .clk_i           (loop_clk),
      .rst_ni          (core_rst_n),
      .mem_sleep_i     (mem_sleep.track),
      .rate_k_i        (host_cfg.rate_k),
      .rs_rate_k_i     (rs_host.rate_k),
      .rs_scale_i      (rs_sched.scale),
      .rs_commit_i     (rs_host.commit),
      .rescale_i       (rescale),
      .rescale_ready_o (rescale_ready),
      .host_i          (host_loop),
      .start_ready_o   (start_ready),
      .rec_valid_i     (rec.valid),
      .rec_i           (rec.rec),
      .status_i        (sched_status.status),
      .cmd_o           (sched_cmd),
      .cmd_ready_i     (sched_cmd_ready),
      .ack_o           (ack),
      .rate_rd_chan_i  (rate_rd_chan),
      .rate_rd_data_o  (rate_rd_data),
      .out_o           (out),
      .reg_req_valid_i (unit_req_valid[UnitLoop]),
      .reg_req_i       (unit_req),
      .reg_rsp_valid_o (unit_rsp_valid[UnitLoop]),
      .reg_rsp_o       (unit_rsp[UnitLoop]),
      .bit_sync_valid_i(bit_sync_valid),
      .bit_sync_i      (bit_sync),
      .loss_of_lock_o  (loss_of_lock),
      .busy_o          (loop_busy)
  );

  // Data extraction
  logic                                                      data_valid;
  data_out_t                                                 data_out;
  logic                                                      nav_valid;
  record_t                                                   nav_rec;
  logic                                                      frame_sync;
  logic                                                      frame_loss;
  logic       [NumChannels-1:0][msl_host_pkg::ChanDataW-1:0] chan_data;

  // Measurements
  logic                                                      meas_rec_valid;
  record_t                                                   meas_rec;
  meas_done_t                                                meas_done;

  // Measurement clock and latch watch
  logic                                                      meas_near;
  logic                                                      meas_wake_busy;
  logic                                                      meas_busy;
  logic                                                      meas_clk;

  msl_meas_wake u_meas_wake (
      .clk_i         (meas_clk),
      .rst_ni        (core_rst_n),
      .enable_i      (meas_cfg.enable),
      .latch_sample_i(latch.sample),
      .sample_index_i(sample_index),
      .near_o        (meas_near),
      .busy_o        (meas_wake_busy)
  );

  msl_meas u_meas (
      .clk_i         (meas_clk),
      .rst_ni        (core_rst_n),
      .mem_sleep_i   (mem_sleep.track),
      .cfg_i         (meas_cfg),
      .enable_set_i  (meas_enable_set),
      .rs_i          (rs_meas),
      .sample_index_i(sample_index),
      .latch_o       (latch),
      .hold_o        (meas_hold),
      .slot_i        (slot),
      .out_valid_i   (data_valid),
      .out_i         (data_out),
      .status_i      (sched_status.status),
      .in_flight_i   (data_in_flight),
      .rec_valid_o   (meas_rec_valid),
      .rec_o         (meas_rec),
      .done_o        (meas_done),
      .busy_o        (meas_busy)
  );

  // Channel start taken by the scheduler
  logic             start_done;

  // Acquisition hand-off and ACQ_DONE event
  acq_handoff_req_t acq_handoff_req;
  acq_handoff_rsp_t acq_handoff_rsp;
  logic             acq_done;

  // Power controller
  msl_pwr u_pwr (
      .clk_i            (core_clk_i),
      .rst_ni           (core_rst_n),
      .test_mode_i      (test_mode_i),
      .reg_req_valid_i  (unit_req_valid[UnitPower]),
      .reg_req_i        (unit_req),
      .reg_rsp_valid_o  (unit_rsp_valid[UnitPower]),
      .reg_rsp_o        (unit_rsp[UnitPower]),
      .write_block_i    (write_block),
      .fe_enable_cfg_i  (host_cfg.fe_enable),
      .fe_enable_o      (fe_enable_o),
      .meas_enable_i    (meas_cfg.enable),
      .latch_sample_i   (latch.sample),
      .latch_after_i    (latch.after),
      .acq_busy_i       (acq_busy),
      .acq_access_i     (unit_req_valid[UnitAcq]),
      .rs_armed_i       (rs_host.armed),
      .sched_o          (pwr_sched),
      .sched_asleep_i   (sched_asleep),
      .units_idle_i     (units_idle),
      .sched_prop_done_i(sched_prop_done),
      .sched_ring_wake_i(sched_ring_wake),
      .clk_req_i        (clk_req),
      .clk_en_o         (clk_en),
      .clk_force_o      (clk_force),
      .force_clocks_o   (force_clocks),
      .mem_sleep_o      (mem_sleep),
      .mem_settled_o    (mem_settled),
      .mem_wake_req_i   (mem_wake_req),
      .mem_awake_o      (mem_awake),
      .ring_write_hold_o(ring_write_hold),
      .wake_irq_o       (wake_irq),
      .on_o             (pwr_on)
  );

  // Acquisition engine, gated inside
  msl_acq u_acq (
      .clk_i               (core_clk_i),
      .rst_ni              (core_rst_n),
      .test_mode_i         (test_mode_i),
      .mem_sleep_i         (mem_sleep.acq),
      .clk_req_o           (acq_clk_req),
      .clk_en_i            (clk_en[PwrAcq]),
      .busy_o              (acq_busy),
      .format_i            (host_cfg.fe.format),
      .rate_k_i            (host_cfg.rate_k),
      .code_gen_cfg_i      (host_cfg.code_gen),
      .sample_index_i      (sample_index),
      .write_block_i       (write_block),
      .stream_start_block_i(stream_start_block),
      .stream_break_i      (stream_break),
      .clearing_i          (fifo_clearing),
      .cap_req_o           (cap_req),
      .cap_rsp_i           (cap_rsp),
      .cm_req_o            (acq_cm_req),
      .cm_addr_o           (acq_cm_addr),
      .cm_ack_i            (acq_cm_ack),
      .cm_rdata_i          (cm_rdata),
      .reg_req_valid_i     (unit_req_valid[UnitAcq]),
      .reg_req_i           (unit_req),
      .reg_rsp_valid_o     (unit_rsp_valid[UnitAcq]),
      .reg_rsp_o           (unit_rsp[UnitAcq]),
      .handoff_req_o       (acq_handoff_req),
      .handoff_rsp_i       (acq_handoff_rsp),
      .done_o              (acq_done)
  );

  // Data extraction, inline between the loop engine and the record writer
  logic data_busy;
  logic data_clk;

  msl_data u_data (
      .clk_i           (data_clk),
      .rst_ni          (core_rst_n),
      .mem_sleep_i     (mem_sleep.track),
      .in_i            (out),
      .status_i        (sched_status.status),
      .reg_req_valid_i (unit_req_valid[UnitData]),
      .reg_req_i       (unit_req),
      .reg_rsp_valid_o (unit_rsp_valid[UnitData]),
      .reg_rsp_o       (unit_rsp[UnitData]),
      .out_valid_o     (data_valid),
      .out_o           (data_out),
      .nav_valid_o     (nav_valid),
      .nav_rec_o       (nav_rec),
      .bit_sync_valid_o(bit_sync_valid),
      .bit_sync_o      (bit_sync),
      .chan_data_o     (chan_data),
      .frame_sync_o    (frame_sync),
      .frame_loss_o    (frame_loss),
      .in_flight_o     (data_in_flight),
      .busy_o          (data_busy)
  );

  // Host port
  msl_host u_host (
      .clk_i            (core_clk_i),
      .rst_ni           (core_rst_n),
      .test_mode_i      (test_mode_i),
      .force_clocks_i   (force_clocks),
      .chan_clk_req_o   (host_chan_clk_req),
      .chan_clk_en_i    (clk_en[PwrHostChan]),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .irq_o            (irq_o),
      .cfg_o            (host_cfg),
      .stream_break_i   (stream_break),
      .break_i          (stream_break_pulse),
      .clearing_i       (fifo_clearing),
      .lost_count_i     (lost_count),
      .sample_index_i   (sample_index),
      .agc_i            (agc),
      .set_rd_valid_i   (settings_rd_valid),
      .set_rd_chan_i    (settings_rd_chan),
      .set_rd_data_o    (settings_rd_data),
      .loop_o           (host_loop),
      .start_ready_i    (start_ready),
      .start_done_i     (start_done),
      .stop_valid_o     (stop_valid),
      .stop_chan_o      (stop_chan),
      .sched_i          (sched_status),
      .ack_i            (ack),
      .lane_enable_i    (clk_en[PwrLane]),
      .chan_data_i      (chan_data),
      .acq_done_i       (acq_done),
      .loss_of_lock_i   (loss_of_lock),
      .frame_sync_i     (frame_sync),
      .frame_loss_i     (frame_loss),
      .rs_i             (rs_host),
      .wake_irq_i       (wake_irq),
      .mem_wake_req_o   (mem_wake_req),
      .mem_awake_i      (mem_awake),
      .acq_handoff_req_i(acq_handoff_req),
      .acq_handoff_rsp_o(acq_handoff_rsp),
      .unit_req_valid_o (unit_req_valid),
      .unit_req_o       (unit_req),
      .unit_rsp_valid_i (unit_rsp_valid),
      .unit_rsp_i       (unit_rsp),
      .meas_cfg_o       (meas_cfg),
      .meas_enable_set_o(meas_enable_set),
      .meas_next_i      (latch.sample),
      .meas_done_i      (meas_done),
      .cm_req_o         (host_cm_req),
      .cm_ack_i         (cm_ack),
      .cm_rdata_i       (cm_rdata),
      .ring_ctrl_o      (dma_ring_ctrl),
      .ring_status_i    (dma_ring_status)
  );

  // Record rings
  record_t epoch_image;

  assign epoch_image = encode_epoch_record(data_out.epoch);

  // Record writer clock and busy level
  logic dma_busy;
  logic dma_clk;

  msl_dma_writer u_dma_writer (
      .clk_i          (dma_clk),
      .rst_ni         (core_rst_n),
      .epoch_valid_i  (data_valid),
      .epoch_rec_i    (epoch_image),
      .meas_valid_i   (meas_rec_valid),
      .meas_rec_i     (meas_rec),
      .nav_valid_i    (nav_valid),
      .nav_rec_i      (nav_rec),
      .ring_ctrl_i    (dma_ring_ctrl),
      .ring_status_o  (dma_ring_status),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .busy_o         (dma_busy)
  );

  // The empty unit slot
  logic unused_unit_slot;

  assign unused_unit_slot = unit_req_valid[UnitNone];

  `MSL_ASSERT(NoRequestToEmptySlot, !unit_req_valid[UnitNone], core_clk_i, core_rst_n)

  // Core reset, clock gates and clock requests
  msl_clock_ctrl u_clock_ctrl (
      .clk_i              (core_clk_i),
      .rst_ni             (core_rst_ni),
      .test_mode_i        (test_mode_i),
      .rst_no             (core_rst_n),
      .ring_req_i         (ring_clk_req),
      .fe_stats_req_i     (fe_stats_clk_req),
      .sched_req_i        (sched_clk_req),
      .acq_req_i          (acq_clk_req),
      .host_chan_req_i    (host_chan_clk_req),
      .job_valid_i        (job.valid),
      .lane_busy_i        (lane_busy),
      .lane_cm_req_i      (lane_cm_req.req),
      .rec_valid_i        (rec.valid),
      .start_valid_i      (host_loop.start_valid),
      .ol_valid_i         (host_loop.ol_valid),
      .open_loop_valid_i  (host_loop.open_loop_valid),
      .rescale_valid_i    (rescale.valid),
      .rs_commit_i        (rs_host.commit),
      .loop_busy_i        (loop_busy),
      .loop_out_valid_i   (out.valid),
      .bit_sync_valid_i   (bit_sync_valid),
      .data_busy_i        (data_busy),
      .data_valid_i       (data_valid),
      .nav_valid_i        (nav_valid),
      .word_strobe_i      (word_strobe),
      .sample_index_i     (sample_index),
      .slot_valid_i       (slot.valid),
      .meas_enable_set_i  (meas_enable_set),
      .rs_meas_go_i       (rs_meas.go),
      .meas_near_i        (meas_near),
      .meas_wake_busy_i   (meas_wake_busy),
      .meas_busy_i        (meas_busy),
      .meas_rec_valid_i   (meas_rec_valid),
      .dma_busy_i         (dma_busy),
      .loop_reg_req_i     (unit_req_valid[UnitLoop]),
      .data_reg_req_i     (unit_req_valid[UnitData]),
      .clk_req_o          (clk_req),
      .clk_en_i           (clk_en),
      .clk_force_i        (clk_force),
      .mem_sleep_i        (mem_sleep),
      .mem_settled_i      (mem_settled),
      .ring_write_hold_i  (ring_write_hold),
      .ring_write_enable_o(ring_write_enable),
      .units_idle_o       (units_idle),
      .ring_clk_o         (ring_clk),
      .fe_stats_clk_o     (fe_stats_clk),
      .sched_clk_o        (sched_clk),
      .lane_clk_o         (lane_clk),
      .loop_clk_o         (loop_clk),
      .data_clk_o         (data_clk),
      .meas_clk_o         (meas_clk),
      .dma_clk_o          (dma_clk),
      .sched_cmd_valid_i  (sched_cmd.valid),
      .sched_cmd_ready_i  (sched_cmd_ready),
      .start_done_o       (start_done)
  );

endmodule
