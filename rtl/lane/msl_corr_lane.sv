// Correlator lane: one 1,024-sample block of one channel per job, 16 samples per cycle.
// The front takes jobs, requests ring words and runs the word sequencer, and the datapath
// turns each registered word into split tap sums, records and the latch slot. The next
// job is taken while the last words of the current one are still in the datapath.
`include "msl_assert.svh"

module msl_corr_lane
  import msl_pkg::*;
  import msl_lane_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                mem_sleep_i,
    input  sample_fmt_e                         format_i,
    input  code_gen_cfg_t                       code_gen_cfg_i,
    input  lane_job_write_t                     job_i,
    output logic                                job_ready_o,
    output ring_read_req_t                      ring_req_o,
    input  ring_read_rsp_t                      ring_rsp_i,
    output lane_wb_write_t                      wb_o,
    output lane_rec_write_t                     rec_o,
    input  meas_latch_t                         latch_i,
    input  meas_hold_t       [   NumChannels-1:0] hold_i,
    output meas_slot_write_t                    slot_o,
    output spacing_refusal_t                    spacing_refused_o,
    output logic                                busy_o,
    input  cm_req_t                             cm_req_i,
    output logic                                cm_ack_o,
    output logic             [CodeMemWordW-1:0] cm_rdata_o
);

  // Between front and datapath
  logic                              word_valid;
  word_info_t                        word;
  logic            [ PhaseFracW-1:0] word_frac;
  logic            [      Inc3W-1:0] word_inc3;
  logic            [WindowChips-1:0] window;
  logic                              carr_valid;
  carr_word_t                        carr;
  context_t                          job_ctx;
  logic                              sum_valid;
  writeback_info_t                   writeback_info;
  context_t                          accum_state;

  msl_lane_front u_front (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .mem_sleep_i           (mem_sleep_i),
      .code_gen_cfg_i        (code_gen_cfg_i),
      .job_valid_i           (job_i.valid),
      .job_ready_o           (job_ready_o),
      .job_i                 (job_i.job),
      .ring_req_o            (ring_req_o.req),
      .ring_addr_o           (ring_req_o.addr),
      .ring_gnt_i            (ring_rsp_i.gnt),
      .ring_valid_i          (ring_rsp_i.valid),
      .ring_data_i           (ring_rsp_i.data),
      .latch_valid_i         (latch_i.valid),
      .latch_sample_i        (latch_i.sample),
      .latch_id_i            (latch_i.id),
      .latch_seq_i           (latch_i.seq),
      .hold_i                (hold_i),
      .cm_req_i              (cm_req_i.req),
      .cm_we_i               (cm_req_i.we),
      .cm_addr_i             (cm_req_i.addr),
      .cm_wdata_i            (cm_req_i.wdata),
      .cm_ack_o              (cm_ack_o),
      .cm_rdata_o            (cm_rdata_o),
      .word_valid_o          (word_valid),
      .word_o                (word),
      .word_frac_o           (word_frac),
      .word_inc3_o           (word_inc3),
      .window_o              (window),
      .carr_valid_o          (carr_valid),
      .carr_o                (carr),
      .job_ctx_o             (job_ctx),
      .sum_valid_i           (sum_valid),
      .writeback_info_i      (writeback_info),
      .accum_state_i         (accum_state),
      .rec_valid_i           (rec_o.valid),
      .slot_valid_i          (slot_o.valid),
      .wb_valid_o            (wb_o.valid),
      .wb_o                  (wb_o.wb),
      .spacing_refused_o     (spacing_refused_o.valid),
      .spacing_refused_chan_o(spacing_refused_o.chan),
      .busy_o                (busy_o)
  );

  msl_lane_datapath u_datapath (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .format_i        (format_i),
      .code_length_i   (code_gen_cfg_i.length),
      .word_valid_i    (word_valid),
      .word_i          (word),
      .word_frac_i     (word_frac),
      .word_inc3_i     (word_inc3),
      .window_i        (window),
      .carr_valid_i    (carr_valid),
      .carr_i          (carr),
      .job_ctx_i       (job_ctx),
      .rec_valid_o     (rec_o.valid),
      .rec_o           (rec_o.rec),
      .slot_valid_o    (slot_o.valid),
      .slot_o          (slot_o.slot),
      .sum_valid_o     (sum_valid),
      .writeback_info_o(writeback_info),
      .accum_state_o   (accum_state)
  );

  `MSL_ASSERT(StrobesNeedBusy, (wb_o.valid || rec_o.valid || slot_o.valid) |-> busy_o, clk_i,
              rst_ni)

  // The writer position of a latch is for the power controller
  logic unused_latch_after;

  assign unused_latch_after = ^latch_i.after;

endmodule
