// AXI4-Lite register port of the baseband
// Requests are sequenced by msl_host_front and decoded by msl_host_decode, the channel
// windows live in msl_host_chan and the global and ring registers in msl_host_regs.
// The front runs on its own gate, opened in the cycle a valid arrives and held until the
// response has been taken, and every ready it drives is qualified by that gate. The window
// RAM's port has a gate of its own, which the scheduler's settings reads also open.
`include "msl_assert.svh"

module msl_host
  import msl_pkg::*;
  import msl_host_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               test_mode_i,
    input  logic                                               force_clocks_i,
    // Clock of the channel windows
    output logic                                               chan_clk_req_o,
    input  logic                                               chan_clk_en_i,
    // AXI4-Lite slave
    input  logic             [   AxilAddrW-1:0]                s_axil_awaddr_i,
    input  logic             [             2:0]                s_axil_awprot_i,
    input  logic                                               s_axil_awvalid_i,
    output logic                                               s_axil_awready_o,
    input  logic             [   AxilDataW-1:0]                s_axil_wdata_i,
    input  logic             [ AxilDataW/8-1:0]                s_axil_wstrb_i,
    input  logic                                               s_axil_wvalid_i,
    output logic                                               s_axil_wready_o,
    output logic             [             1:0]                s_axil_bresp_o,
    output logic                                               s_axil_bvalid_o,
    input  logic                                               s_axil_bready_i,
    input  logic             [   AxilAddrW-1:0]                s_axil_araddr_i,
    input  logic             [             2:0]                s_axil_arprot_i,
    input  logic                                               s_axil_arvalid_i,
    output logic                                               s_axil_arready_o,
    output logic             [   AxilDataW-1:0]                s_axil_rdata_o,
    output logic             [             1:0]                s_axil_rresp_o,
    output logic                                               s_axil_rvalid_o,
    input  logic                                               s_axil_rready_i,
    output logic                                               irq_o,
    // front end, stream monitor and AGC
    output host_cfg_t                                          cfg_o,
    input  logic                                               stream_break_i,
    input  logic                                               break_i,
    input  logic                                               clearing_i,
    input  logic             [            31:0]                lost_count_i,
    input  sample_index_t                                      sample_index_i,
    input  agc_report_t                                        agc_i,
    // code generator and channels
    input  logic                                               set_rd_valid_i,
    input  chan_t                                              set_rd_chan_i,
    output chan_settings_t                                     set_rd_data_o,
    output host_loop_t                                         loop_o,
    input  logic                                               start_ready_i,
    input  logic                                               start_done_i,
    output logic                                               stop_valid_o,
    output chan_t                                              stop_chan_o,
    input  sched_status_t                                      sched_i,
    input  epoch_ack_write_t                                   ack_i,
    input  logic                                               lane_enable_i,
    input  logic             [ NumChannels-1:0][ChanDataW-1:0] chan_data_i,
    // unit events
    input  logic                                               acq_done_i,
    input  logic                                               loss_of_lock_i,
    input  logic                                               frame_sync_i,
    input  logic                                               frame_loss_i,
    // rate switch and power control
    input  rs_host_t                                           rs_i,
    input  logic                                               wake_irq_i,
    output logic                                               mem_wake_req_o,
    input  logic                                               mem_awake_i,
    // acquisition hand-off
    input  acq_handoff_req_t                                   acq_handoff_req_i,
    output acq_handoff_rsp_t                                   acq_handoff_rsp_o,
    // unit register ports
    output logic             [ NumRegUnits-1:0]                unit_req_valid_o,
    output unit_reg_req_t                                      unit_req_o,
    input  logic             [ NumRegUnits-1:0]                unit_rsp_valid_i,
    input  unit_reg_rsp_t    [ NumRegUnits-1:0]                unit_rsp_i,
    // measurements
    output meas_cfg_t                                          meas_cfg_o,
    output logic                                               meas_enable_set_o,
    input  sample_index_t                                      meas_next_i,
    input  meas_done_t                                         meas_done_i,
    // code memory window
    output cm_req_t                                            cm_req_o,
    input  logic                                               cm_ack_i,
    input  logic             [CodeMemWordW-1:0]                cm_rdata_i,
    // record rings
    output dma_ring_ctrl_t                                     ring_ctrl_o,
    input  dma_ring_status_t                                   ring_status_i
);

  // Front clock
  logic front_req;
  logic front_en;
  logic front_clk;

  assign front_en = front_req || force_clocks_i || !rst_ni;

  msl_clock_gate u_front_clock_gate (
      .clk_i      (clk_i),
      .en_i       (front_en),
      .test_mode_i(test_mode_i),
      .clk_o      (front_clk)
  );

  // Request sequence and decode
  logic                           decode;
  logic         [  AxilAddrW-1:0] addr;
  logic         [  AxilDataW-1:0] wdata;
  logic         [AxilDataW/8-1:0] wstrb;
  logic                           handoff_active;
  chan_t                          addr_chan;
  chan_field_t                    addr_field;
  logic                           needs_wake;
  req_kind_e                      kind;
  reg_unit_e                      unit;
  logic                           chan_idle;
  logic                           gen_changed;
  logic                           write_error;
  logic                           read_error;
  logic                           chan_req_valid;
  chan_op_e                       chan_req_op;
  acq_handoff_t                   handoff;
  logic                           chan_rsp_valid;
  logic         [  AxilDataW-1:0] chan_rd_data;
  win_start_t                     chan_start;
  rates_t                         chan_ol_rates;
  logic                           chan_store_we;
  logic         [NumChannels-1:0] code_source;
  logic                           regs_we;
  logic                           regs_re;
  logic         [  AxilDataW-1:0] regs_rdata;
  logic                           unit_timeout;
  logic         [NumRegUnits-1:0] unit_owed;

  msl_host_front u_front (
      .clk_i                (clk_i),
      .front_clk_i          (front_clk),
      .rst_ni               (rst_ni),
      .front_en_i           (front_en),
      .front_req_o          (front_req),
      .s_axil_awaddr_i      (s_axil_awaddr_i),
      .s_axil_awvalid_i     (s_axil_awvalid_i),
      .s_axil_awready_o     (s_axil_awready_o),
      .s_axil_wdata_i       (s_axil_wdata_i),
      .s_axil_wstrb_i       (s_axil_wstrb_i),
      .s_axil_wvalid_i      (s_axil_wvalid_i),
      .s_axil_wready_o      (s_axil_wready_o),
      .s_axil_bresp_o       (s_axil_bresp_o),
      .s_axil_bvalid_o      (s_axil_bvalid_o),
      .s_axil_bready_i      (s_axil_bready_i),
      .s_axil_araddr_i      (s_axil_araddr_i),
      .s_axil_arvalid_i     (s_axil_arvalid_i),
      .s_axil_arready_o     (s_axil_arready_o),
      .s_axil_rdata_o       (s_axil_rdata_o),
      .s_axil_rresp_o       (s_axil_rresp_o),
      .s_axil_rvalid_o      (s_axil_rvalid_o),
      .s_axil_rready_i      (s_axil_rready_i),
      .decode_o             (decode),
      .addr_o               (addr),
      .wdata_o              (wdata),
      .wstrb_o              (wstrb),
      .handoff_active_o     (handoff_active),
      .addr_chan_i          (addr_chan),
      .addr_field_i         (addr_field),
      .needs_wake_i         (needs_wake),
      .kind_i               (kind),
      .unit_i               (unit),
      .chan_idle_i          (chan_idle),
      .gen_changed_i        (gen_changed),
      .write_error_i        (write_error),
      .read_error_i         (read_error),
      .chan_req_valid_o     (chan_req_valid),
      .chan_req_op_o        (chan_req_op),
      .handoff_o            (handoff),
      .chan_rsp_valid_i     (chan_rsp_valid),
      .chan_rd_data_i       (chan_rd_data),
      .chan_start_i         (chan_start),
      .chan_ol_rates_i      (chan_ol_rates),
      .regs_we_o            (regs_we),
      .regs_re_o            (regs_re),
      .regs_rdata_i         (regs_rdata),
      .start_valid_o        (loop_o.start_valid),
      .start_ready_i        (start_ready_i),
      .start_done_i         (start_done_i),
      .start_o              (loop_o.start),
      .stop_valid_o         (stop_valid_o),
      .stop_chan_o          (stop_chan_o),
      .ol_valid_o           (loop_o.ol_valid),
      .ol_o                 (loop_o.ol),
      .refused_i            (sched_i.refused),
      .rs_armed_i           (rs_i.armed),
      .mem_wake_req_o       (mem_wake_req_o),
      .mem_awake_i          (mem_awake_i),
      .acq_handoff_valid_i  (acq_handoff_req_i.valid),
      .acq_handoff_ready_o  (acq_handoff_rsp_o.ready),
      .acq_handoff_i        (acq_handoff_req_i.handoff),
      .acq_handoff_done_o   (acq_handoff_rsp_o.done),
      .acq_handoff_refused_o(acq_handoff_rsp_o.refused),
      .unit_req_valid_o     (unit_req_valid_o),
      .unit_req_o           (unit_req_o),
      .unit_rsp_valid_i     (unit_rsp_valid_i),
      .unit_rsp_i           (unit_rsp_i),
      .unit_timeout_o       (unit_timeout),
      .unit_owed_o          (unit_owed),
      .cm_req_o             (cm_req_o.req),
      .cm_we_o              (cm_req_o.we),
      .cm_addr_o            (cm_req_o.addr),
      .cm_wdata_o           (cm_req_o.wdata),
      .cm_ack_i             (cm_ack_i),
      .cm_rdata_i           (cm_rdata_i)
  );

  msl_host_decode u_decode (
      .clk_i           (front_clk),
      .rst_ni          (rst_ni),
      .decode_i        (decode),
      .addr_i          (addr),
      .wstrb_i         (wstrb),
      .handoff_active_i(handoff_active),
      .chan_status_i   (sched_i.status),
      .code_source_i   (code_source),
      .unit_owed_i     (unit_owed),
      .chan_o          (addr_chan),
      .field_o         (addr_field),
      .needs_wake_o    (needs_wake),
      .kind_o          (kind),
      .unit_o          (unit),
      .chan_idle_o     (chan_idle),
      .gen_changed_o   (gen_changed),
      .write_error_o   (write_error),
      .read_error_o    (read_error)
  );

  // Channel windows
  logic chan_store_clk;

  msl_clock_gate u_chan_clock_gate (
      .clk_i      (clk_i),
      .en_i       (chan_clk_en_i),
      .test_mode_i(test_mode_i),
      .clk_o      (chan_store_clk)
  );

  // Window RAM port
  logic win_port_req;
  logic win_en;
  logic win_clk;

  assign win_en = front_en || win_port_req;

  msl_clock_gate u_win_clock_gate (
      .clk_i      (clk_i),
      .en_i       (win_en),
      .test_mode_i(test_mode_i),
      .clk_o      (win_clk)
  );

  msl_host_chan u_chan (
      .clk_i            (win_clk),
      .store_clk_i      (chan_store_clk),
      .rst_ni           (rst_ni),
      .clk_req_o        (chan_clk_req_o),
      .port_req_o       (win_port_req),
      .store_we_o       (chan_store_we),
      .req_valid_i      (chan_req_valid),
      .req_op_i         (chan_req_op),
      .req_chan_i       (addr_chan),
      .req_field_i      (addr_field),
      .req_data_i       (wdata),
      .handoff_i        (handoff),
      .rsp_valid_o      (chan_rsp_valid),
      .rd_data_o        (chan_rd_data),
      .start_o          (chan_start),
      .ol_rates_o       (chan_ol_rates),
      .set_rd_valid_i   (set_rd_valid_i),
      .set_rd_chan_i    (set_rd_chan_i),
      .set_rd_data_o    (set_rd_data_o),
      .status_i         (sched_i.status),
      .ack_valid_i      (ack_i.valid),
      .ack_i            (ack_i.ack),
      .data_i           (chan_data_i),
      .code_source_o    (code_source),
      .open_loop_valid_o(loop_o.open_loop_valid),
      .open_loop_chan_o (loop_o.open_loop_chan),
      .open_loop_o      (loop_o.open_loop)
  );

  // Global and ring registers
  msl_host_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .force_clocks_i   (force_clocks_i),
      .we_i             (regs_we),
      .re_i             (regs_re),
      .addr_i           (addr),
      .wdata_i          (wdata),
      .rdata_o          (regs_rdata),
      .irq_o            (irq_o),
      .fe_cfg_o         (cfg_o.fe),
      .fe_enable_o      (cfg_o.fe_enable),
      .rate_k_o         (cfg_o.rate_k),
      .stall_limit_o    (cfg_o.stall_limit),
      .agc_window_o     (cfg_o.agc_window),
      .agc_restart_o    (cfg_o.agc_restart),
      .stream_clear_o   (cfg_o.stream_clear),
      .stream_break_i   (stream_break_i),
      .break_i          (break_i),
      .clearing_i       (clearing_i),
      .lost_count_i     (lost_count_i),
      .sample_index_i   (sample_index_i),
      .agc_stats_i      (agc_i.stats),
      .agc_seq_i        (agc_i.seq),
      .agc_done_i       (agc_i.done),
      .code_gen_cfg_o   (cfg_o.code_gen),
      .chan_active_i    (sched_i.active),
      .chan_stopped_i   (sched_i.stopped),
      .refused_i        (sched_i.refused),
      .lane_enable_i    (lane_enable_i),
      .acq_done_i       (acq_done_i),
      .loss_of_lock_i   (loss_of_lock_i),
      .frame_sync_i     (frame_sync_i),
      .frame_loss_i     (frame_loss_i),
      .rs_commit_i      (rs_i.commit),
      .rs_rate_k_i      (rs_i.rate_k),
      .rs_period_int_i  (rs_i.period_int),
      .rs_period_frac_i (rs_i.period_frac),
      .rs_irq_i         (rs_i.irq),
      .wake_irq_i       (wake_irq_i),
      .unit_timeout_i   (unit_timeout),
      .unit_owed_i      (unit_owed),
      .meas_cfg_o       (meas_cfg_o),
      .meas_enable_set_o(meas_enable_set_o),
      .meas_next_i      (meas_next_i),
      .meas_done_seq_i  (meas_done_i.seq),
      .meas_done_count_i(meas_done_i.count),
      .meas_done_i      (meas_done_i.done),
      .ring_ctrl_o      (ring_ctrl_o),
      .ring_status_i    (ring_status_i)
  );

  // Protection bits are ignored
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // No row write or acknowledgement reaches the window flops while their clock stops
  `MSL_ASSERT(ChanQuietWhenGated, !chan_clk_en_i |-> !chan_store_we && !ack_i.valid, clk_i, rst_ni)

endmodule
