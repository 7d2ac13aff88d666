// Acquisition control: the phases of one search
//
// A start checks the settings, forms the carrier, decimation and bin-step increments in the
// shared rate multiplier and prepares capture and the rotator base while the code fill runs.
// Capture then fills the snapshot, the stream runs every group and bin, the last drain settles,
// and the scan and the threshold and hand-off step finish the search. An abort or an error
// stops every sequencer with one strobe in the cycle it is seen and ends the search there.
`include "msl_assert.svh"

module msl_acq_ctrl
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           start_i,
    input  logic                                           abort_i,
    input  acq_cfg_t                                       cfg_i,
    input  logic          [                          31:0] rate_k_i,
    input  code_gen_cfg_t                                  code_gen_cfg_i,
    input  sample_index_t                                  sample_index_i,
    input  logic                                           stream_break_i,
    input  logic                                           clearing_i,
    output logic                                           busy_o,
    output logic                                           done_o,
    output acq_error_e                                     error_o,
    output logic          [                          31:0] cycles_o,
    output sample_index_t                                  snapshot_o,
    output logic          [                      NcoW-1:0] dec_inc_o,
    output logic                                           stop_o,
    // capture and decimation
    output logic                                           cap_prepare_o,
    output logic          [                      NcoW-1:0] carr_inc_o,
    input  logic                                           cap_prepared_i,
    output logic                                           cap_start_o,
    output logic                                           cap_stop_o,
    output logic          [SampleIndexW-SampleInWordW-1:0] cap_word_o,
    input  logic                                           cap_error_i,
    input  acq_error_e                                     cap_error_code_i,
    output logic          [                SnapIndexW-1:0] length_o,
    input  logic                                           decim_done_i,
    // code fill
    output logic                                           fill_start_o,
    input  logic                                           fill_done_i,
    // search
    output logic                                           stream_prepare_o,
    output logic          [                      NcoW-1:0] step_inc_o,
    input  logic                                           stream_prepared_i,
    output logic                                           stream_start_o,
    input  logic                                           stream_busy_i,
    input  logic                                           drain_busy_i,
    output logic                                           scan_start_o,
    input  logic                                           scan_done_i,
    output logic                                           result_start_o,
    input  logic                                           result_done_i,
    input  logic                                           result_offered_i
);

  localparam int unsigned SettleCycles = 6;
  localparam int unsigned MulAgeW = $clog2(msl_loop_pkg::RateMulLatency + 1);
  localparam int unsigned BlockShift = $clog2(BlockSamples);

  acq_ctrl_state_e                  state_q;
  logic                             abort_q;

  // Settings check
  logic            [2*MsFieldW-1:0] snapshot_ms;
  logic                             bad_settings;

  assign snapshot_ms = (2 * MsFieldW)'(cfg_i.coherent) * (2 * MsFieldW)'(cfg_i.dwells);
  assign bad_settings = (cfg_i.bin_count == '0) || (cfg_i.bin_count > BinsFieldW'(MaxBins)) ||
      (cfg_i.coherent == '0) || (cfg_i.dwells == '0) ||
      (snapshot_ms > (2 * MsFieldW)'(MaxSnapshotMs)) ||
      (code_gen_cfg_i.length != chip_t'(CodeChips));

  // Increments through the shared rate multiplier: carrier, decimation, bin step
  logic                   mul_valid;
  logic                   mul_signed;
  logic     [       31:0] mul_freq;
  logic     [       31:0] mul_rate_k;
  logic                   mul_done;
  logic                   mul_taken;
  logic     [MulAgeW-1:0] mul_age_q;
  logic     [   NcoW-1:0] mul_inc;
  acq_inc_e               issue_q;
  acq_inc_e               taken_q;

  // Every operation rounds at bit 28 and results come back in order, so no tag is needed
  logic                   mul_tag;

  msl_loop_rate_mul u_rate_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (mul_valid),
      .tag_i   (1'b0),
      .signed_i(mul_signed),
      .scale_i (1'b0),
      .freq_i  (mul_freq),
      .rate_k_i(mul_rate_k),
      .valid_o (mul_done),
      .tag_o   (mul_tag),
      .inc_o   (mul_inc)
  );

  always_comb begin
    mul_valid  = 1'b0;
    mul_signed = 1'b0;
    mul_freq   = cfg_i.center_freq;
    mul_rate_k = rate_k_i;
    if (state_q == CtrlMultiply) begin
      mul_valid = issue_q != IncDone;
      unique case (issue_q)
        IncCarrier:    mul_signed = 1'b1;
        IncDecimation: mul_freq = DecFreq;
        default: begin
          mul_freq   = cfg_i.bin_step;
          mul_rate_k = DecRateK;
        end
      endcase
    end
  end

  // A product of an aborted search can still come out of the multiplier after the next start,
  // so results count only from the multiplier latency after the first issue on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_age_q <= '0;
    end else if (state_q != CtrlMultiply) begin
      mul_age_q <= '0;
    end else if (mul_age_q != '1) begin
      mul_age_q <= mul_age_q + 1'b1;
    end
  end

  assign mul_taken = mul_done && (mul_age_q >= MulAgeW'(msl_loop_pkg::RateMulLatency));

  // Phases
  logic          [      NcoW-1:0] carr_inc_q;
  logic          [      NcoW-1:0] dec_inc_q;
  logic          [      NcoW-1:0] step_inc_q;
  sample_index_t                  snapshot_q;
  logic          [SnapIndexW-1:0] length_q;
  logic                           fill_done_q;
  logic          [           2:0] settle_q;
  logic          [          31:0] cycles_q;
  logic                           done_q;
  acq_error_e                     error_q;
  logic                           broken;
  logic                           in_capture;
  logic                           abort_now;
  logic                           fail;
  acq_error_e                     fail_code;

  assign broken = stream_break_i || clearing_i;
  assign in_capture = (state_q == CtrlMultiply) || (state_q == CtrlPrepare) ||
      (state_q == CtrlPrepareWait) || (state_q == CtrlCapture);
  assign abort_now  = abort_q && (state_q != CtrlIdle) &&
      !((state_q == CtrlResult) && result_offered_i);

  always_comb begin
    fail      = 1'b0;
    fail_code = AcqErrNone;
    if (abort_now) begin
      fail      = 1'b1;
      fail_code = AcqErrAborted;
    end else if (in_capture && broken) begin
      fail      = 1'b1;
      fail_code = AcqErrStreamBreak;
    end else if ((state_q == CtrlCapture) && cap_error_i) begin
      fail      = 1'b1;
      fail_code = cap_error_code_i;
    end else if ((state_q == CtrlMultiply) && mul_taken && (taken_q == IncDecimation) &&
                 ((mul_inc < DecIncMin) || (mul_inc > DecIncMax))) begin
      fail      = 1'b1;
      fail_code = AcqErrBadConfig;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CtrlIdle;
      issue_q     <= IncCarrier;
      taken_q     <= IncCarrier;
      carr_inc_q  <= '0;
      dec_inc_q   <= '0;
      step_inc_q  <= '0;
      snapshot_q  <= '0;
      length_q    <= '0;
      fill_done_q <= 1'b0;
      settle_q    <= '0;
      cycles_q    <= '0;
      done_q      <= 1'b0;
      error_q     <= AcqErrNone;
      abort_q     <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      abort_q <= abort_i;
      if (state_q != CtrlIdle) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if (fill_done_i) begin
        fill_done_q <= 1'b1;
      end

      if (fail) begin
        state_q <= CtrlIdle;
        done_q  <= 1'b1;
        error_q <= fail_code;
      end else begin
        unique case (state_q)
          CtrlIdle: begin
            if (start_i) begin
              cycles_q    <= 32'd1;
              issue_q     <= IncCarrier;
              taken_q     <= IncCarrier;
              fill_done_q <= 1'b0;
              length_q    <= SnapIndexW'(snapshot_ms) * SnapIndexW'(SamplesPerMs);
              if (cfg_i.snapshot[SampleIndexW-1:SampleInWordW] == '0) begin
                snapshot_q <= {sample_index_i[SampleIndexW-1:BlockShift] + 1'b1, BlockShift'(0)};
              end else begin
                snapshot_q <= {cfg_i.snapshot[SampleIndexW-1:SampleInWordW], SampleInWordW'(0)};
              end
              if (bad_settings) begin
                done_q  <= 1'b1;
                error_q <= AcqErrBadConfig;
              end else begin
                error_q <= AcqErrNone;
                state_q <= CtrlMultiply;
              end
            end
          end

          CtrlMultiply: begin
            if (issue_q != IncDone) begin
              issue_q <= acq_inc_e'(issue_q + 1'b1);
            end
            if (mul_taken) begin
              taken_q <= acq_inc_e'(taken_q + 1'b1);
              unique case (taken_q)
                IncCarrier:    carr_inc_q <= mul_inc;
                IncDecimation: dec_inc_q <= mul_inc;
                default: begin
                  step_inc_q <= mul_inc;
                  state_q    <= CtrlPrepare;
                end
              endcase
            end
          end

          CtrlPrepare: state_q <= CtrlPrepareWait;

          CtrlPrepareWait: begin
            if (cap_prepared_i && stream_prepared_i) begin
              state_q <= CtrlCapture;
            end
          end

          CtrlCapture: begin
            if (decim_done_i) begin
              state_q <= CtrlFillWait;
            end
          end

          CtrlFillWait: begin
            if (fill_done_q) begin
              state_q <= CtrlSearch;
            end
          end

          CtrlSearch: begin
            if (!stream_busy_i && !stream_start_o) begin
              settle_q <= 3'(SettleCycles);
              state_q  <= CtrlSettle;
            end
          end

          CtrlSettle: begin
            settle_q <= settle_q - 1'b1;
            if (settle_q == '0) begin
              state_q <= CtrlDrain;
            end
          end

          CtrlDrain: begin
            if (!drain_busy_i) begin
              state_q <= CtrlScan;
            end
          end

          CtrlScan: begin
            if (scan_done_i) begin
              state_q <= CtrlResult;
            end
          end

          CtrlResult: begin
            if (result_done_i) begin
              state_q <= CtrlIdle;
              done_q  <= 1'b1;
            end
          end

          default: state_q <= CtrlIdle;
        endcase
      end
    end
  end

  // Strobes on entry to each phase
  logic entered_search_q;
  logic entered_scan_q;
  logic entered_result_q;
  logic entered_capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_search_q  <= 1'b0;
      entered_scan_q    <= 1'b0;
      entered_result_q  <= 1'b0;
      entered_capture_q <= 1'b0;
    end else begin
      entered_search_q  <= state_q == CtrlSearch;
      entered_scan_q    <= state_q == CtrlScan;
      entered_result_q  <= state_q == CtrlResult;
      entered_capture_q <= state_q == CtrlCapture;
    end
  end

  assign cap_prepare_o    = (state_q == CtrlPrepare) && !fail;
  assign stream_prepare_o = cap_prepare_o;
  assign fill_start_o     = cap_prepare_o;
  assign cap_start_o      = (state_q == CtrlCapture) && !entered_capture_q && !fail;
  assign cap_stop_o       = fail || ((state_q == CtrlCapture) && decim_done_i);
  assign stream_start_o   = (state_q == CtrlSearch) && !entered_search_q;
  assign scan_start_o     = (state_q == CtrlScan) && !entered_scan_q;
  assign result_start_o   = (state_q == CtrlResult) && !entered_result_q;

  assign carr_inc_o       = carr_inc_q;
  assign step_inc_o       = step_inc_q;
  assign dec_inc_o        = dec_inc_q;
  assign cap_word_o       = snapshot_q[SampleIndexW-1:SampleInWordW];
  assign length_o         = length_q;
  assign snapshot_o       = snapshot_q;
  // Busy covers the cycle of the done pulse, so a START meeting it is refused
  assign busy_o           = (state_q != CtrlIdle) || done_q;
  assign done_o           = done_q;
  assign error_o          = error_q;
  assign cycles_o         = cycles_q;
  assign stop_o           = fail;

  // Settings read elsewhere and low index bits
  logic unused_inputs;

  assign unused_inputs = ^{
    mul_tag,
    cfg_i.code,
    cfg_i.snapshot[SampleInWordW-1:0],
    cfg_i.threshold,
    cfg_i.handoff_chan,
    cfg_i.handoff,
    cfg_i.code_freq,
    cfg_i.requant,
    code_gen_cfg_i.taps1,
    code_gen_cfg_i.taps2,
    code_gen_cfg_i.stages1,
    code_gen_cfg_i.stages2,
    sample_index_i[BlockShift-1:0]
  };

  `MSL_ASSERT(StartOnlyIdle, start_i |-> state_q == CtrlIdle, clk_i, rst_ni)
  `MSL_ASSERT(DoneIdle, done_o |-> state_q == CtrlIdle, clk_i, rst_ni)

endmodule
