// Acquisition engine
//
// Capture copies a snapshot out of the ring into SRAM, the search streams it through a rotator
// into 512 correlators for every code-phase group and bin, and the drain, the maximum table
// and a final scan turn the sums into a peak, a second peak and an optional hand-off. The unit
// gates its own clock and runs it only while a search, a register access, a code-memory read or
// a capture read is under way.
`include "msl_assert.svh"

module msl_acq
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                test_mode_i,
    input  logic                                mem_sleep_i,
    output logic                                clk_req_o,
    input  logic                                clk_en_i,
    output logic                                busy_o,
    // front end and code settings
    input  sample_fmt_e                         format_i,
    input  logic             [            31:0] rate_k_i,
    input  code_gen_cfg_t                       code_gen_cfg_i,
    // time base
    input  sample_index_t                       sample_index_i,
    input  block_t                              write_block_i,
    input  block_t                              stream_start_block_i,
    input  logic                                stream_break_i,
    input  logic                                clearing_i,
    // ring capture port
    output ring_read_req_t                      cap_req_o,
    input  ring_read_rsp_t                      cap_rsp_i,
    // code memory
    output logic                                cm_req_o,
    output logic             [CodeMemAddrW-1:0] cm_addr_o,
    input  logic                                cm_ack_i,
    input  logic             [CodeMemWordW-1:0] cm_rdata_i,
    // unit register port
    input  logic                                reg_req_valid_i,
    input  unit_reg_req_t                       reg_req_i,
    output logic                                reg_rsp_valid_o,
    output unit_reg_rsp_t                       reg_rsp_o,
    // hand-off to the host
    output acq_handoff_req_t                    handoff_req_o,
    input  acq_handoff_rsp_t                    handoff_rsp_i,
    // ACQ_DONE event
    output logic                                done_o
);

  // Clock gate
  logic busy;
  logic done;
  logic clk;

  // The power controller opens the gate on this request, and also during reset so that the
  // checkers see the reset at a clock edge. A ring word granted in the cycle an abort or a
  // stream break stops capture returns after busy has fallen, so its return asks for the clock
  // too.
  assign clk_req_o = busy || done || reg_req_valid_i || reg_rsp_valid_o || cm_req_o || cap_rsp_i.valid;

  msl_clock_gate u_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i),
      .test_mode_i(test_mode_i),
      .clk_o      (clk)
  );

  // Registers
  acq_cfg_t                   cfg;
  logic                       start;
  logic                       abort;
  acq_error_e                 error;
  acq_result_t                result;
  acq_handoff_status_t        handoff_status;
  logic                [31:0] cycles;
  sample_index_t              snapshot;

  msl_acq_regs u_regs (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .req_valid_i(reg_req_valid_i),
      .req_i      (reg_req_i),
      .rsp_valid_o(reg_rsp_valid_o),
      .rsp_o      (reg_rsp_o),
      .busy_i     (busy),
      .cfg_o      (cfg),
      .start_o    (start),
      .abort_o    (abort),
      .done_i     (done),
      .error_i    (error),
      .result_i   (result),
      .handoff_i  (handoff_status),
      .cycles_i   (cycles),
      .snapshot_i (snapshot)
  );

  // Control
  logic                                        stop;
  logic       [                      NcoW-1:0] dec_inc;
  logic                                        cap_prepare;
  logic       [                      NcoW-1:0] carr_inc;
  logic                                        cap_prepared;
  logic                                        cap_start;
  logic                                        cap_stop;
  logic       [SampleIndexW-SampleInWordW-1:0] cap_word;
  logic                                        cap_error;
  acq_error_e                                  cap_error_code;
  logic       [                SnapIndexW-1:0] length;
  logic                                        decim_done;
  logic                                        fill_start;
  logic                                        fill_done;
  logic                                        stream_prepare;
  logic       [                      NcoW-1:0] step_inc;
  logic                                        stream_prepared;
  logic                                        stream_start;
  logic                                        stream_busy;
  logic                                        drain_busy;
  logic                                        scan_start;
  logic                                        scan_done;
  logic                                        result_start;
  logic                                        result_done;
  logic                                        result_offered;

  msl_acq_ctrl u_ctrl (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .abort_i          (abort),
      .cfg_i            (cfg),
      .rate_k_i         (rate_k_i),
      .code_gen_cfg_i   (code_gen_cfg_i),
      .sample_index_i   (sample_index_i),
      .stream_break_i   (stream_break_i),
      .clearing_i       (clearing_i),
      .busy_o           (busy),
      .done_o           (done),
      .error_o          (error),
      .cycles_o         (cycles),
      .snapshot_o       (snapshot),
      .dec_inc_o        (dec_inc),
      .stop_o           (stop),
      .cap_prepare_o    (cap_prepare),
      .carr_inc_o       (carr_inc),
      .cap_prepared_i   (cap_prepared),
      .cap_start_o      (cap_start),
      .cap_stop_o       (cap_stop),
      .cap_word_o       (cap_word),
      .cap_error_i      (cap_error),
      .cap_error_code_i (cap_error_code),
      .length_o         (length),
      .decim_done_i     (decim_done),
      .fill_start_o     (fill_start),
      .fill_done_i      (fill_done),
      .stream_prepare_o (stream_prepare),
      .step_inc_o       (step_inc),
      .stream_prepared_i(stream_prepared),
      .stream_start_o   (stream_start),
      .stream_busy_i    (stream_busy),
      .drain_busy_i     (drain_busy),
      .scan_start_o     (scan_start),
      .scan_done_i      (scan_done),
      .result_start_o   (result_start),
      .result_done_i    (result_done),
      .result_offered_i (result_offered)
  );

  // Capture
  logic                                    wipe_valid;
  wipe_t [SamplesPerWord-1:0]              wipe_i;
  wipe_t [SamplesPerWord-1:0]              wipe_q;
  logic  [  SamplesPerWord:0][OffsetW-1:0] offset;

  msl_acq_capture u_capture (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .format_i            (format_i),
      .prepare_i           (cap_prepare),
      .carr_inc_i          (carr_inc),
      .dec_inc_i           (dec_inc),
      .prepared_o          (cap_prepared),
      .start_i             (cap_start),
      .word_i              (cap_word),
      .stop_i              (cap_stop),
      .error_o             (cap_error),
      .error_code_o        (cap_error_code),
      .sample_index_i      (sample_index_i),
      .write_block_i       (write_block_i),
      .stream_start_block_i(stream_start_block_i),
      .stream_break_i      (stream_break_i),
      .clearing_i          (clearing_i),
      .cap_req_o           (cap_req_o.req),
      .cap_addr_o          (cap_req_o.addr),
      .cap_gnt_i           (cap_rsp_i.gnt),
      .cap_valid_i         (cap_rsp_i.valid),
      .cap_data_i          (cap_rsp_i.data),
      .valid_o             (wipe_valid),
      .wipe_i_o            (wipe_i),
      .wipe_q_o            (wipe_q),
      .offset_o            (offset)
  );

  logic                 snap_we;
  logic [SnapAddrW-1:0] snap_waddr;
  logic [SnapWordW-1:0] snap_wdata;

  msl_acq_decim u_decim (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .start_i  (cap_start),
      .stop_i   (stop),
      .length_i (length),
      .requant_i(cfg.requant),
      .valid_i  (wipe_valid),
      .wipe_i_i (wipe_i),
      .wipe_q_i (wipe_q),
      .offset_i (offset),
      .we_o     (snap_we),
      .waddr_o  (snap_waddr),
      .wdata_o  (snap_wdata),
      .done_o   (decim_done)
  );

  // Snapshot
  logic                 snap_re;
  logic [SnapAddrW-1:0] snap_raddr;
  logic [SnapWordW-1:0] snap_rdata;

  msl_acq_snapshot u_snapshot (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .we_i   (snap_we),
      .waddr_i(snap_waddr),
      .wdata_i(snap_wdata),
      .re_i   (snap_re),
      .raddr_i(snap_raddr),
      .rdata_o(snap_rdata)
  );

  // Code
  logic                 fill_valid;
  logic [FillChips-1:0] fill_chips;

  msl_acq_code_fill u_code_fill (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .start_i     (fill_start),
      .stop_i      (stop),
      .code_i      (cfg.code),
      .gen_cfg_i   (code_gen_cfg_i),
      .fill_valid_o(fill_valid),
      .fill_chips_o(fill_chips),
      .done_o      (fill_done),
      .cm_req_o    (cm_req_o),
      .cm_addr_o   (cm_addr_o),
      .cm_ack_i    (cm_ack_i),
      .cm_rdata_i  (cm_rdata_i)
  );

  // Search stream and rotator
  logic                    stream_valid;
  logic        [SlotW-1:0] stream_sample;
  stream_tag_t             stream_tag;
  logic        [ NcoW-1:0] stream_rot_inc;

  msl_acq_stream u_stream (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .prepare_i  (stream_prepare),
      .step_inc_i (step_inc),
      .prepared_o (stream_prepared),
      .start_i    (stream_start),
      .stop_i     (stop),
      .bin_count_i(cfg.bin_count),
      .coherent_i (cfg.coherent),
      .dwells_i   (cfg.dwells),
      .busy_o     (stream_busy),
      .rd_req_o   (snap_re),
      .rd_addr_o  (snap_raddr),
      .rd_data_i  (snap_rdata),
      .valid_o    (stream_valid),
      .sample_o   (stream_sample),
      .tag_o      (stream_tag),
      .rot_inc_o  (stream_rot_inc)
  );

  logic        mid_valid;
  stream_tag_t mid_tag;
  logic        rot_valid;
  stream_tag_t rot_tag;
  wipe_t       rot_i;
  wipe_t       rot_q;

  msl_acq_rotator u_rotator (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .stop_i     (stop),
      .valid_i    (stream_valid),
      .sample_i   (stream_sample),
      .tag_i      (stream_tag),
      .rot_inc_i  (stream_rot_inc),
      .mid_valid_o(mid_valid),
      .mid_tag_o  (mid_tag),
      .valid_o    (rot_valid),
      .tag_o      (rot_tag),
      .ri_o       (rot_i),
      .rq_o       (rot_q)
  );

  // Delay line and correlators
  logic  [NumCorr-1:0] code;
  logic                bank_shift;
  corr_t               bank_i;
  corr_t               bank_q;

  msl_acq_code_line u_code_line (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .fill_valid_i(fill_valid),
      .fill_chips_i(fill_chips),
      .load_i      (mid_valid && mid_tag.unit_first),
      .group_i     (mid_tag.ctx.group),
      .shift_i     (rot_valid),
      .code_o      (code)
  );

  msl_acq_corr u_corr (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .valid_i   (rot_valid),
      .ms_first_i(rot_tag.ms_first),
      .ms_last_i (rot_tag.ms_last),
      .ri_i      (rot_i),
      .rq_i      (rot_q),
      .code_i    (code),
      .shift_i   (bank_shift),
      .bank_i_o  (bank_i),
      .bank_q_o  (bank_q)
  );

  // Drain and maximum table
  logic                       mt_we;
  logic       [HalfChipW-1:0] mt_waddr;
  max_entry_t                 mt_wdata;
  logic                       mt_re;
  logic       [HalfChipW-1:0] mt_raddr;
  max_entry_t                 mt_rdata;

  msl_acq_drain u_drain (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .sleep_i  (mem_sleep_i),
      .stop_i   (stop),
      .dump_i   (rot_valid && rot_tag.ms_last),
      .ctx_i    (rot_tag.ctx),
      .bank_i_i (bank_i),
      .bank_q_i (bank_q),
      .shift_o  (bank_shift),
      .busy_o   (drain_busy),
      .mt_we_o  (mt_we),
      .mt_addr_o(mt_waddr),
      .mt_data_o(mt_wdata)
  );

  msl_acq_max_table u_max_table (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .we_i   (mt_we),
      .waddr_i(mt_waddr),
      .wdata_i(mt_wdata),
      .re_i   (mt_re),
      .raddr_i(mt_raddr),
      .rdata_o(mt_rdata)
  );

  // Scan, threshold and hand-off
  logic scan_busy;

  msl_acq_scan u_scan (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .start_i (scan_start),
      .stop_i  (stop),
      .re_o    (mt_re),
      .raddr_o (mt_raddr),
      .rdata_i (mt_rdata),
      .busy_o  (scan_busy),
      .done_o  (scan_done),
      .peak_o  (result.peak),
      .second_o(result.second)
  );

  logic result_busy;

  msl_acq_handoff u_handoff (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .start_i          (result_start),
      .stop_i           (stop),
      .peak_i           (result.peak),
      .second_i         (result.second),
      .cfg_i            (cfg),
      .dec_inc_i        (dec_inc),
      .snapshot_i       (snapshot),
      .write_block_i    (write_block_i),
      .busy_o           (result_busy),
      .offered_o        (result_offered),
      .done_o           (result_done),
      .found_o          (result.found),
      .status_o         (handoff_status),
      .handoff_valid_o  (handoff_req_o.valid),
      .handoff_ready_i  (handoff_rsp_i.ready),
      .handoff_o        (handoff_req_o.handoff),
      .handoff_done_i   (handoff_rsp_i.done),
      .handoff_refused_i(handoff_rsp_i.refused)
  );

  assign done_o = done;
  assign busy_o = busy;

  // Tag fields that only the drain or the stream use
  logic unused_tags;

  assign unused_tags = ^{mid_tag.ms_first, mid_tag.ms_last, rot_tag.unit_first};

  `MSL_ASSERT(ScanOnlyBusy, scan_busy |-> busy, clk_i, rst_ni)
  `MSL_ASSERT(ResultOnlyBusy, result_busy |-> busy, clk_i, rst_ni)
  `MSL_ASSERT(OfferNotStopped, result_offered |-> !stop, clk_i, rst_ni)
  `MSL_ASSERT(NoCaptureIdle, cap_req_o.req |-> busy, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `MSL_ASSERT(GateOpenOnRequest, clk_req_o |-> clk_en_i, clk_i, rst_ni)
  `MSL_COVER(CaptureWordAfterSearch, cap_rsp_i.valid && !busy && !done, clk_i, rst_ni)

endmodule
