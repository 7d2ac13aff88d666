// Acquisition unit testbench top: flat fields for the C++ driver
`include "msl_assert.svh"

module tb_acq_top
  import msl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [             1:0] format_i,
    input  logic [            31:0] rate_k_i,
    input  logic [       LfsrW-1:0] taps1_i,
    input  logic [       LfsrW-1:0] taps2_i,
    input  logic [ LfsrStagesW-1:0] stages1_i,
    input  logic [ LfsrStagesW-1:0] stages2_i,
    input  logic [       ChipW-1:0] length_i,
    input  logic [            63:0] sample_index_i,
    input  logic [            31:0] write_block_i,
    input  logic [            31:0] stream_start_block_i,
    input  logic                    stream_break_i,
    input  logic                    clearing_i,
    // ring
    output logic                    cap_req_o,
    output logic [   RingAddrW-1:0] cap_addr_o,
    input  logic                    cap_gnt_i,
    input  logic                    cap_valid_i,
    input  logic [            63:0] cap_slots_i,
    input  logic [             7:0] cap_blank_i,
    // code memory
    output logic                    cm_req_o,
    output logic [CodeMemAddrW-1:0] cm_addr_o,
    input  logic                    cm_ack_i,
    input  logic [CodeMemWordW-1:0] cm_rdata_i,
    // registers
    input  logic                    reg_req_valid_i,
    input  logic                    reg_write_i,
    input  logic [   AxilAddrW-1:0] reg_addr_i,
    input  logic [   AxilDataW-1:0] reg_wdata_i,
    output logic                    reg_rsp_valid_o,
    output logic                    reg_error_o,
    output logic [   AxilDataW-1:0] reg_rdata_o,
    // hand-off
    output logic                    handoff_valid_o,
    input  logic                    handoff_ready_i,
    output logic [       ChanW-1:0] handoff_chan_o,
    output logic                    handoff_source_o,
    output logic [   CodeSlotW-1:0] handoff_slot_o,
    output logic [       LfsrW-1:0] handoff_seed1_o,
    output logic [       LfsrW-1:0] handoff_seed2_o,
    output logic [            31:0] handoff_block_o,
    output logic [       ChipW-1:0] handoff_chip_o,
    output logic [            31:0] handoff_frac_o,
    output logic [            31:0] handoff_carr_freq_o,
    output logic [            31:0] handoff_code_freq_o,
    input  logic                    handoff_done_i,
    input  logic                    handoff_refused_i,
    output logic                    done_o
);

  code_gen_cfg_t    code_gen_cfg;
  ring_word_t       cap_data;
  unit_reg_req_t    reg_req;
  unit_reg_rsp_t    reg_rsp;
  acq_handoff_t     handoff;
  acq_handoff_req_t handoff_req;
  acq_handoff_rsp_t handoff_rsp;

  assign handoff_valid_o = handoff_req.valid;
  assign handoff = handoff_req.handoff;
  assign handoff_rsp = '{
          ready: handoff_ready_i,
          done: handoff_done_i,
          refused: handoff_refused_i
      };

  assign code_gen_cfg = '{
          taps1: taps1_i,
          taps2: taps2_i,
          stages1: stages1_i,
          stages2: stages2_i,
          length: length_i
      };
  assign cap_data = {cap_blank_i, cap_slots_i};
  assign reg_req = '{write: reg_write_i, addr: reg_addr_i, wdata: reg_wdata_i};

  // The engine's own gate opens on its request, as the power controller would
  logic           acq_clk_req;
  logic           acq_busy;

  ring_read_req_t cap_port_req;
  ring_read_rsp_t cap_port_rsp;

  assign cap_req_o    = cap_port_req.req;
  assign cap_addr_o   = cap_port_req.addr;
  assign cap_port_rsp = '{gnt: cap_gnt_i, valid: cap_valid_i, data: cap_data};

  msl_acq u_acq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .test_mode_i         (1'b0),
      .mem_sleep_i         (1'b0),
      .clk_req_o           (acq_clk_req),
      .clk_en_i            (acq_clk_req || !rst_ni),
      .busy_o              (acq_busy),
      .format_i            (sample_fmt_e'(format_i)),
      .rate_k_i            (rate_k_i),
      .code_gen_cfg_i      (code_gen_cfg),
      .sample_index_i      (sample_index_i),
      .write_block_i       (write_block_i),
      .stream_start_block_i(stream_start_block_i),
      .stream_break_i      (stream_break_i),
      .clearing_i          (clearing_i),
      .cap_req_o           (cap_port_req),
      .cap_rsp_i           (cap_port_rsp),
      .cm_req_o            (cm_req_o),
      .cm_addr_o           (cm_addr_o),
      .cm_ack_i            (cm_ack_i),
      .cm_rdata_i          (cm_rdata_i),
      .reg_req_valid_i     (reg_req_valid_i),
      .reg_req_i           (reg_req),
      .reg_rsp_valid_o     (reg_rsp_valid_o),
      .reg_rsp_o           (reg_rsp),
      .handoff_req_o       (handoff_req),
      .handoff_rsp_i       (handoff_rsp),
      .done_o              (done_o)
  );

  assign reg_error_o         = reg_rsp.error;
  assign reg_rdata_o         = reg_rsp.rdata;
  assign handoff_chan_o      = handoff.chan;
  assign handoff_source_o    = handoff.code_cfg.source;
  assign handoff_slot_o      = handoff.code_cfg.slot;
  assign handoff_seed1_o     = handoff.code_cfg.seed1;
  assign handoff_seed2_o     = handoff.code_cfg.seed2;
  assign handoff_block_o     = handoff.start_block;
  assign handoff_chip_o      = handoff.code_phase.chip;
  assign handoff_frac_o      = handoff.code_phase.frac;
  assign handoff_carr_freq_o = handoff.carr_freq;
  assign handoff_code_freq_o = handoff.code_freq;

  // Events from the ring, the code memory, the host and the hand-off reach an open gate
  logic arrivals;

  assign arrivals = cap_valid_i || cm_ack_i || reg_req_valid_i || handoff_done_i
      || (handoff_valid_o && handoff_ready_i);

  `MSL_ASSERT(ArrivalsOnOpenGate, arrivals |-> acq_clk_req, clk_i, rst_ni)

endmodule
