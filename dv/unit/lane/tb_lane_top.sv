// Lane testbench top: flat fields for the C++ driver, contexts kept per channel
module tb_lane_top
  import msl_pkg::*;
#(
    localparam int unsigned TbChannels = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [                 1:0] format_i,
    input  logic [           LfsrW-1:0] taps1_i,
    input  logic [           LfsrW-1:0] taps2_i,
    input  logic [     LfsrStagesW-1:0] stages1_i,
    input  logic [     LfsrStagesW-1:0] stages2_i,
    input  logic [           ChipW-1:0] length_i,
    // job
    input  logic                        job_valid_i,
    output logic                        job_ready_o,
    input  logic                        job_fresh_i,
    input  logic [           ChanW-1:0] job_chan_i,
    input  logic [            GenW-1:0] job_gen_i,
    input  logic [          BlockW-1:0] job_block_i,
    input  logic [           ChipW-1:0] start_chip_i,
    input  logic [                31:0] start_frac_i,
    input  logic [                31:0] start_code_inc_i,
    input  logic [                31:0] start_carr_phase_i,
    input  logic [                31:0] start_carr_inc_i,
    input  logic [                 9:0] start_cfg_i,
    input  logic [                 9:0] cfg_host_i,
    input  logic [                31:0] rate_code_inc_i,
    input  logic [                31:0] rate_carr_inc_i,
    input  logic                        code_source_i,
    input  logic [       CodeSlotW-1:0] code_slot_i,
    input  logic [           LfsrW-1:0] seed1_i,
    input  logic [           LfsrW-1:0] seed2_i,
    // ring
    output logic                        ring_req_o,
    output logic [       RingAddrW-1:0] ring_addr_o,
    input  logic                        ring_gnt_i,
    input  logic                        ring_valid_i,
    input  logic [                63:0] ring_slots_i,
    input  logic [                 7:0] ring_blank_i,
    // latch
    input  logic                        latch_valid_i,
    input  logic [                63:0] latch_sample_i,
    input  logic [                15:0] latch_id_i,
    input  logic [                15:0] latch_seq_i,
    // slot holds
    input  logic [     NumChannels-1:0] hold_held_i,
    input  logic [NumChannels*GenW-1:0] hold_gen_i,
    // results
    output logic                        rec_valid_o,
    output logic [           ChanW-1:0] rec_chan_o,
    output logic [            GenW-1:0] rec_gen_o,
    output logic [                15:0] rec_epoch_o,
    output logic [                19:0] rec_ei_o,
    output logic [                19:0] rec_eq_o,
    output logic [                19:0] rec_pi_o,
    output logic [                19:0] rec_pq_o,
    output logic [                19:0] rec_li_o,
    output logic [                19:0] rec_lq_o,
    output logic [                 9:0] rec_cfg_o,
    output logic                        rec_changed_o,
    output logic                        rec_marker_o,
    output logic                        wb_valid_o,
    output logic [           ChanW-1:0] wb_chan_o,
    output logic [            GenW-1:0] wb_gen_o,
    output logic                        wb_has_epoch_o,
    output logic [                15:0] wb_epoch_o,
    output logic                        slot_valid_o,
    output logic [           ChanW-1:0] slot_chan_o,
    output logic [            GenW-1:0] slot_gen_o,
    output logic [           ChipW-1:0] slot_chip_o,
    output logic [                31:0] slot_frac_o,
    output logic [                15:0] slot_epoch_o,
    output logic [                31:0] slot_carr_phase_o,
    output logic [                31:0] slot_carr_cycles_o,
    output logic [                31:0] slot_code_inc_o,
    output logic [                31:0] slot_carr_inc_o,
    output logic [                15:0] slot_id_o,
    output logic [                31:0] slot_low_o,
    output logic [                15:0] slot_seq_o,
    output logic                        refused_o,
    output logic                        busy_o,
    // code memory
    input  logic                        cm_req_i,
    input  logic                        cm_we_i,
    input  logic [    CodeMemAddrW-1:0] cm_addr_i,
    input  logic [    CodeMemWordW-1:0] cm_wdata_i,
    output logic                        cm_ack_o,
    output logic [    CodeMemWordW-1:0] cm_rdata_o
);

  context_t        ctx_store    [TbChannels];
  sched_cmd_t      cmd;
  lane_job_t       job;
  lane_writeback_t wb;
  epoch_rec_t      rec;
  meas_slot_t      slot;
  code_gen_cfg_t   gen_cfg;
  ring_word_t      ring_word;
  chan_t           refused_chan;

  always_comb begin
    cmd                 = '0;
    cmd.code_phase.chip = start_chip_i;
    cmd.code_phase.frac = start_frac_i;
    cmd.code_inc        = start_code_inc_i;
    cmd.carr_phase      = start_carr_phase_i;
    cmd.carr_inc        = start_carr_inc_i;
    cmd.cfg             = start_cfg_i;
    job                 = '0;
    job.chan            = job_chan_i;
    job.gen             = job_gen_i;
    job.block           = job_block_i;
    job.ctx             = job_fresh_i ? context_init(cmd) : ctx_store[job_chan_i[2:0]];
    job.cfg_host        = cfg_host_i;
    job.code_cfg.source = code_src_e'(code_source_i);
    job.code_cfg.slot   = code_slot_i;
    job.code_cfg.seed1  = seed1_i;
    job.code_cfg.seed2  = seed2_i;
    job.rates.code_inc  = rate_code_inc_i;
    job.rates.carr_inc  = rate_carr_inc_i;
    gen_cfg.taps1       = taps1_i;
    gen_cfg.taps2       = taps2_i;
    gen_cfg.stages1     = stages1_i;
    gen_cfg.stages2     = stages2_i;
    gen_cfg.length      = length_i;
    ring_word.slot      = ring_slots_i;
    ring_word.blank     = ring_blank_i;
  end

  always_ff @(posedge clk_i) begin
    if (wb_valid_o) begin
      ctx_store[wb.chan[2:0]] <= wb.ctx;
    end
  end

  ring_read_req_t ring_port_req;
  ring_read_rsp_t ring_port_rsp;

  assign ring_req_o    = ring_port_req.req;
  assign ring_addr_o   = ring_port_req.addr;
  assign ring_port_rsp = '{gnt: ring_gnt_i, valid: ring_valid_i, data: ring_word};

  cm_req_t cm_port_req;

  assign cm_port_req = '{req: cm_req_i, we: cm_we_i, addr: cm_addr_i, wdata: cm_wdata_i};

  meas_latch_t                   latch;

  meas_hold_t  [NumChannels-1:0] hold;

  assign latch = '{
          valid: latch_valid_i,
          sample : latch_sample_i,
          after: '0,
          id: latch_id_i,
          seq: latch_seq_i
      };

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      hold[c].held = hold_held_i[c];
      hold[c].gen  = hold_gen_i[c*GenW+:GenW];
    end
  end

  meas_slot_write_t slot_write;

  assign slot_valid_o = slot_write.valid;
  assign slot         = slot_write.slot;

  lane_wb_write_t   wb_write;
  lane_rec_write_t  rec_write;
  spacing_refusal_t refusal;

  assign wb_valid_o   = wb_write.valid;
  assign wb           = wb_write.wb;
  assign rec_valid_o  = rec_write.valid;
  assign rec          = rec_write.rec;
  assign refused_o    = refusal.valid;
  assign refused_chan = refusal.chan;

  msl_corr_lane u_lane (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mem_sleep_i      (1'b0),
      .format_i         (sample_fmt_e'(format_i)),
      .code_gen_cfg_i   (gen_cfg),
      .job_i            ('{valid: job_valid_i, job: job}),
      .job_ready_o      (job_ready_o),
      .ring_req_o       (ring_port_req),
      .ring_rsp_i       (ring_port_rsp),
      .wb_o             (wb_write),
      .rec_o            (rec_write),
      .latch_i          (latch),
      .hold_i           (hold),
      .slot_o           (slot_write),
      .spacing_refused_o(refusal),
      .busy_o           (busy_o),
      .cm_req_i         (cm_port_req),
      .cm_ack_o         (cm_ack_o),
      .cm_rdata_o       (cm_rdata_o)
  );

  assign rec_chan_o         = rec.chan;
  assign rec_gen_o          = rec.gen;
  assign rec_epoch_o        = rec.epoch;
  assign rec_ei_o           = rec.acc.early.i;
  assign rec_eq_o           = rec.acc.early.q;
  assign rec_pi_o           = rec.acc.prompt.i;
  assign rec_pq_o           = rec.acc.prompt.q;
  assign rec_li_o           = rec.acc.late.i;
  assign rec_lq_o           = rec.acc.late.q;
  assign rec_cfg_o          = rec.cfg;
  assign rec_changed_o      = rec.cfg_changed;
  assign rec_marker_o       = rec.latch_marker;
  assign wb_chan_o          = wb.chan;
  assign wb_gen_o           = wb.gen;
  assign wb_has_epoch_o     = wb.next_has_epoch;
  assign wb_epoch_o         = wb.next_epoch;
  assign slot_chan_o        = slot.chan;
  assign slot_gen_o         = slot.gen;
  assign slot_chip_o        = slot.code_phase.chip;
  assign slot_frac_o        = slot.code_phase.frac;
  assign slot_epoch_o       = slot.epoch_count;
  assign slot_carr_phase_o  = slot.carr_phase;
  assign slot_carr_cycles_o = slot.carr_cycles;
  assign slot_code_inc_o    = slot.code_inc;
  assign slot_carr_inc_o    = slot.carr_inc;
  assign slot_id_o          = slot.latch_id;
  assign slot_low_o         = slot.latch_low;
  assign slot_seq_o         = slot.latch_seq;

endmodule
