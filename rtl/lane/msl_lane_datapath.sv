// Sample datapath of the correlator lane, from the registered sequencer word to the records.
// It expands the 16 sample phases, places every tap in the code window, wipes off the
// carrier and splits each tap's products at that tap's own epoch crossing. The split sums
// go to the accumulators, and the latch slot is taken from the word that holds the sample.
`include "msl_assert.svh"

module msl_lane_datapath
  import msl_pkg::*;
  import msl_lane_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  sample_fmt_e                       format_i,
    input  chip_t                             code_length_i,
    // words from the sequencer
    input  logic                              word_valid_i,
    input  word_info_t                        word_i,
    input  logic            [ PhaseFracW-1:0] word_frac_i,
    input  logic            [      Inc3W-1:0] word_inc3_i,
    input  logic            [WindowChips-1:0] window_i,
    input  logic                              carr_valid_i,
    input  carr_word_t                        carr_i,
    input  context_t                          job_ctx_i,
    // records and the latch slot
    output logic                              rec_valid_o,
    output epoch_rec_t                        rec_o,
    output logic                              slot_valid_o,
    output meas_slot_t                        slot_o,
    // last summed word, for the write-back
    output logic                              sum_valid_o,
    output writeback_info_t                   writeback_info_o,
    output context_t                          accum_state_o
);

  localparam int unsigned NumTaps = 3;
  localparam int unsigned SampleSumW = PhaseFracW + 5;
  localparam int unsigned SixteenthW = 10;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned WipeW = 5;
  localparam int unsigned WordSumW = 9;
  localparam int unsigned SixteenthShift = $clog2(ChipSixteenths);

  typedef logic signed [1:0] rel_t;

  logic [ChipW:0] length;

  assign length = {1'b0, code_length_i};

  // Fields of a word that the accumulators still need
  // Stage 2: fraction plus 0..3 increments, distance to the end of the code
  logic                         s2_valid_q;
  word_info_t                   s2_q;
  logic       [      Inc3W-1:0] s2_inc3_q;
  logic       [ SampleSumW-1:0] s2_low_q    [QuarterSamples];
  logic       [        ChipW:0] s2_to_end_q;
  logic       [WindowChips-1:0] s2_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_q        <= '0;
      s2_inc3_q   <= '0;
      s2_low_q    <= '{default: '0};
      s2_to_end_q <= '0;
      s2_window_q <= '0;
    end else begin
      s2_valid_q <= word_valid_i;
      if (word_valid_i) begin
        s2_q        <= word_i;
        s2_inc3_q   <= word_inc3_i;
        s2_low_q[0] <= SampleSumW'(word_frac_i);
        s2_low_q[1] <= SampleSumW'(word_frac_i) + SampleSumW'(word_i.inc);
        s2_low_q[2] <= SampleSumW'(word_frac_i) + SampleSumW'({word_i.inc, 1'b0});
        s2_low_q[3] <= SampleSumW'(word_frac_i) + SampleSumW'(word_inc3_i);
        s2_to_end_q <= length - {1'b0, word_i.chip};
        s2_window_q <= window_i;
      end
    end
  end

  // Stage 3: the 16 prompt phases relative to the word's chip
  logic                                       s3_valid_q;
  word_info_t                                 s3_q;
  logic       [    SampleSumW-1:0]            s3_phase_q       [SamplesPerWord];
  logic       [           ChipW:0]            s3_to_end_q;
  logic       [   WindowChips-1:0]            s3_window_q;
  logic       [SamplesPerWord-1:0][TrigW-1:0] s3_octant_q;
  logic       [          NcoW-1:0]            s3_carr_phase_q;
  logic       [   CycleDeltaW-1:0]            s3_carr_delta_q;
  logic       [          NcoW-1:0]            s3_carr_cycles_q;
  logic       [          NcoW-1:0]            s3_carr_inc_q;
  logic       [    SampleSumW-1:0]            quad             [  WordQuarters];

  always_comb begin
    quad[0] = '0;
    quad[1] = SampleSumW'({s2_q.inc, 2'b0});
    quad[2] = SampleSumW'({s2_q.inc, 3'b0});
    quad[3] = SampleSumW'({s2_inc3_q, 2'b0});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q       <= 1'b0;
      s3_q             <= '0;
      s3_phase_q       <= '{default: '0};
      s3_to_end_q      <= '0;
      s3_window_q      <= '0;
      s3_octant_q      <= '0;
      s3_carr_phase_q  <= '0;
      s3_carr_delta_q  <= '0;
      s3_carr_cycles_q <= '0;
      s3_carr_inc_q    <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_q        <= s2_q;
        s3_to_end_q <= s2_to_end_q;
        s3_window_q <= s2_window_q;
        s3_octant_q <= carr_i.octant;
        for (int k = 0; k < SamplesPerWord; k++) begin
          s3_phase_q[k] <= s2_low_q[k%QuarterSamples] + quad[k/QuarterSamples];
        end
        // Carrier state of the latch sample only
        s3_carr_phase_q  <= carr_i.sample_phase[s2_q.latch_low[SampleInWordW-1:0]];
        s3_carr_delta_q  <= carr_i.cycle_delta[s2_q.latch_low[SampleInWordW-1:0]];
        s3_carr_cycles_q <= carr_i.word_cycles;
        s3_carr_inc_q    <= carr_i.word_inc;
      end
    end
  end

  // Stage 4: boundary sample, tap offsets in the window, wipe-off
  logic        [SamplesPerWord-1:0] prompt_wrap;
  logic        [SamplesPerWord-1:0] after_boundary;
  logic        [       OffsetW-1:0] offset         [       NumTaps][SamplesPerWord];
  logic signed [         WipeW-1:0] wiped          [SamplesPerWord][             2];

  // A 1-bit real sample has no magnitude bit
  function automatic level_t sample_value(logic sign, logic mag, sample_fmt_e format);
    return sample_level(sign, mag && (format != FmtReal1));
  endfunction

  always_comb begin
    for (int k = 0; k < SamplesPerWord; k++) begin
      logic   [        SixteenthW-1:0] sixteenths;
      logic   [SpacingSixteenthsW-1:0] spacing;
      level_t                          value_i;
      level_t                          value_q;
      level_t                          cos_value;
      level_t                          sin_value;
      logic                            blanked;

      prompt_wrap[k] = ((ChipW + 1)'(s3_phase_q[k][SampleSumW-1:PhaseFracW]) >= s3_to_end_q);
      after_boundary[k] = s3_q.bstart || (s3_q.boundary && prompt_wrap[k]);
      spacing = after_boundary[k] ? s3_q.spacing_after : s3_q.spacing_before;
      sixteenths = s3_phase_q[k][SampleSumW-1:PhaseFracW-SixteenthShift]
          + SixteenthW'(ChipSixteenths);
      offset[TapEarly][k] = OffsetW'((sixteenths + SixteenthW'(spacing)) >> SixteenthShift);
      offset[TapPrompt][k] = OffsetW'(sixteenths >> SixteenthShift);
      offset[TapLate][k] = OffsetW'((sixteenths - SixteenthW'(spacing)) >> SixteenthShift);

      // Wipe-off: I' = I cos + Q sin, Q' = Q cos - I sin
      value_i = sample_value(s3_q.data.slot[k].i_sign, s3_q.data.slot[k].i_mag, format_i);
      value_q = (format_i == FmtReal1 || format_i == FmtReal2) ? 3'sd0 :
          sample_value(s3_q.data.slot[k].q_sign, s3_q.data.slot[k].q_mag, format_i);
      cos_value = carrier_cos(s3_octant_q[k]);
      sin_value = carrier_sin(s3_octant_q[k]);
      blanked = s3_q.data.blank[k/2];
      wiped[k][0] = value_i * cos_value + value_q * sin_value;
      wiped[k][1] = value_q * cos_value - value_i * sin_value;
      if (blanked) begin
        wiped[k][0] = '0;
        wiped[k][1] = '0;
      end
    end
  end

  // Latch sample state
  logic                     s3_latch;
  logic [SampleInWordW-1:0] boundary_sample;
  logic                     latch_before_boundary;
  logic [   SampleSumW-1:0] latch_phase;
  logic [          ChipW:0] latch_chip;

  assign s3_latch = s3_valid_q && s3_q.latch;

  always_comb begin
    boundary_sample = '0;
    for (int k = SamplesPerWord - 1; k >= 0; k--) begin
      if (after_boundary[k]) begin
        boundary_sample = SampleInWordW'(k);
      end
    end
  end

  assign latch_before_boundary = s3_q.boundary && (s3_q.latch_low[SampleInWordW-1:0] < boundary_sample);
  assign latch_phase = s3_phase_q[s3_q.latch_low[SampleInWordW-1:0]];
  assign latch_chip = {1'b0, s3_q.chip} + (ChipW + 1)'(latch_phase[SampleSumW-1:PhaseFracW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_o <= 1'b0;
      slot_o       <= '0;
    end else begin
      slot_valid_o <= s3_latch;
      if (s3_latch) begin
        slot_o.chan <= s3_q.chan;
        slot_o.gen <= s3_q.gen;
        slot_o.latch_id <= s3_q.latch_id;
        slot_o.latch_low <= s3_q.latch_low;
        slot_o.latch_seq <= s3_q.latch_seq;
        slot_o.code_phase.chip <= prompt_wrap[s3_q.latch_low[SampleInWordW-1:0]] ? ChipW'(latch_chip - length)
            : latch_chip[ChipW-1:0];
        slot_o.code_phase.frac <= latch_phase[PhaseFracW-1:0];
        slot_o.epoch_count     <= s3_q.epoch + EpochCountW'(prompt_wrap[s3_q.latch_low[SampleInWordW-1:0]]
            && !s3_q.bstart);
        slot_o.carr_phase <= s3_carr_phase_q;
        slot_o.carr_cycles <= s3_carr_cycles_q + NcoW'(signed'(s3_carr_delta_q));
        slot_o.code_inc <= s3_q.inc;
        slot_o.carr_inc <= s3_carr_inc_q;
      end
    end
  end

  // Stage 4 registers
  logic                             s4_valid_q;
  lane_word_tag_t                   s4_q;
  chip_t                            s4_chip_q;
  logic           [EpochCountW-1:0] s4_epoch_q;
  logic                             s4_wrap16_q;
  logic           [    OffsetW-1:0] s4_offset_q       [       NumTaps][SamplesPerWord];
  logic signed    [      WipeW-1:0] s4_wiped_q        [SamplesPerWord][             2];
  logic           [        ChipW:0] s4_to_end_q;
  logic           [WindowChips-1:0] s4_window_q;
  logic                             s4_latch_q;
  logic                             s4_latch_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q        <= 1'b0;
      s4_q              <= '0;
      s4_chip_q         <= '0;
      s4_epoch_q        <= '0;
      s4_wrap16_q       <= 1'b0;
      s4_offset_q       <= '{default: '{default: '0}};
      s4_wiped_q        <= '{default: '{default: '0}};
      s4_to_end_q       <= '0;
      s4_window_q       <= '0;
      s4_latch_q        <= 1'b0;
      s4_latch_before_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_q.first        <= s3_q.first;
        s4_q.last         <= s3_q.last;
        s4_q.cfg_after    <= s3_q.cfg_after;
        s4_q.cfg_changed  <= s3_q.cfg_changed;
        s4_q.chan         <= s3_q.chan;
        s4_q.gen          <= s3_q.gen;
        s4_chip_q         <= s3_q.chip;
        s4_epoch_q        <= s3_q.epoch;
        s4_wrap16_q       <= s3_q.wrap16;
        s4_offset_q       <= offset;
        s4_wiped_q        <= wiped;
        s4_to_end_q       <= s3_to_end_q;
        s4_window_q       <= s3_window_q;
        s4_latch_q        <= s3_latch;
        s4_latch_before_q <= s3_latch && latch_before_boundary;
      end
    end
  end

  // Stage 5: tap epochs, before and after masks, products
  rel_t                                          rel         [NumTaps] [SamplesPerWord];
  rel_t                                          acc_rel_q   [NumTaps];
  rel_t                                          acc_rel     [NumTaps];
  logic                                          discard_q;
  logic                                          discard;
  logic        [NumTaps-1:0][SamplesPerWord-1:0] before_mask;
  logic        [NumTaps-1:0][SamplesPerWord-1:0] after_mask;
  logic signed [  WipeW-1:0]                     product     [NumTaps] [SamplesPerWord] [2];

  always_comb begin
    for (int k = 0; k < SamplesPerWord; k++) begin
      for (int t = 0; t < NumTaps; t++) begin
        logic chip_bit;
        rel[t][k] = 2'sd0;
        if ({1'b0, s4_offset_q[t][k]} > (OffsetW + 1)'(s4_to_end_q)
            && s4_to_end_q < (ChipW + 1)'(WindowChips)) begin
          rel[t][k] = 2'sd1;
        end else if (s4_chip_q == '0 && s4_offset_q[t][k] == '0) begin
          rel[t][k] = -2'sd1;
        end
        chip_bit         = s4_window_q[s4_offset_q[t][k]];
        product[t][k][0] = chip_bit ? -s4_wiped_q[k][0] : s4_wiped_q[k][0];
        product[t][k][1] = chip_bit ? -s4_wiped_q[k][1] : s4_wiped_q[k][1];
      end
    end

    // A fresh channel starts every tap in the epoch of its first sample
    for (int t = 0; t < NumTaps; t++) begin
      acc_rel[t] = acc_rel_q[t];
    end
    discard = discard_q;
    if (s4_q.first) begin
      if (job_ctx_i.fresh) begin
        for (int t = 0; t < NumTaps; t++) begin
          acc_rel[t] = rel[t][0];
        end
        discard = (rel[TapLate][0] == -2'sd1);
      end else begin
        acc_rel[TapPrompt] = job_ctx_i.prompt_behind ? -2'sd1 : 2'sd0;
        acc_rel[TapEarly]  = acc_rel[TapPrompt] + (job_ctx_i.early_ahead ? 2'sd1 : 2'sd0);
        acc_rel[TapLate]   = job_ctx_i.late_behind ? -2'sd1 : 2'sd0;
        discard            = job_ctx_i.late_discard;
      end
    end

    for (int t = 0; t < NumTaps; t++) begin
      for (int k = 0; k < SamplesPerWord; k++) begin
        before_mask[t][k] = (rel[t][k] == acc_rel[t]);
        after_mask[t][k]  = (rel[t][k] > acc_rel[t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_rel_q <= '{default: '0};
      discard_q <= 1'b0;
    end else if (s4_valid_q) begin
      for (int t = 0; t < NumTaps; t++) begin
        acc_rel_q[t] <= rel[t][SamplesPerWord-1] - rel_t'(s4_wrap16_q);
      end
      discard_q <= discard && !(|after_mask[TapLate]);
    end
  end

  // Stage 5 registers: masks and products
  logic s5_valid_q;
  lane_word_tag_t s5_q;
  logic [NumTaps-1:0][SamplesPerWord-1:0] s5_before_mask_q;
  logic [NumTaps-1:0][SamplesPerWord-1:0] s5_after_mask_q;
  logic signed [WipeW-1:0] s5_product_q[NumTaps][SamplesPerWord][2];
  logic [NumTaps-1:0] s5_cross_q;
  logic s5_discard_q;
  logic [EpochCountW-1:0] s5_rec_epoch_q;
  logic s5_latch_q;
  logic s5_latch_before_q;
  logic s5_ctx_early_ahead_q;
  logic s5_ctx_late_behind_q;
  logic s5_ctx_discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q           <= 1'b0;
      s5_q                 <= '0;
      s5_before_mask_q     <= '0;
      s5_after_mask_q      <= '0;
      s5_product_q         <= '{default: '0};
      s5_cross_q           <= '0;
      s5_discard_q         <= 1'b0;
      s5_rec_epoch_q       <= '0;
      s5_latch_q           <= 1'b0;
      s5_latch_before_q    <= 1'b0;
      s5_ctx_early_ahead_q <= 1'b0;
      s5_ctx_late_behind_q <= 1'b0;
      s5_ctx_discard_q     <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_q              <= s4_q;
        s5_before_mask_q  <= before_mask;
        s5_after_mask_q   <= after_mask;
        s5_product_q      <= product;
        s5_discard_q      <= discard;
        s5_rec_epoch_q    <= s4_epoch_q + EpochCountW'(signed'(acc_rel[TapLate]));
        s5_latch_q        <= s4_latch_q;
        s5_latch_before_q <= s4_latch_before_q;
        for (int t = 0; t < NumTaps; t++) begin
          s5_cross_q[t] <= |after_mask[t];
        end
        // Tap epochs for the write-back, relative to the next block's first sample
        s5_ctx_late_behind_q <= (rel[TapLate][SamplesPerWord-1] - rel_t'(s4_wrap16_q)) == -2'sd1;
        s5_ctx_discard_q <= discard && !(|after_mask[TapLate]);
        // The early sum is kept relative to the prompt sum instead. When early and prompt both
        // cross on the next block's first sample, the early sum is one epoch behind that sample.
        s5_ctx_early_ahead_q <= rel[TapEarly][SamplesPerWord-1] == 2'sd1
            && rel[TapPrompt][SamplesPerWord-1] == 2'sd0;
      end
    end
  end

  // Stage 6: split sums
  // Each sum is written as a balanced tree. A plain loop of adds synthesizes to a
  // chain of 16 adders in series that uses most of the cycle.
  localparam int unsigned PairW = WipeW + 1;
  localparam int unsigned QuadW = WipeW + 2;
  localparam int unsigned OctetW = WipeW + 3;

  function automatic logic signed [WordSumW-1:0] masked_sum(
      logic [SamplesPerWord-1:0] mask, logic signed [WipeW-1:0] terms[SamplesPerWord]);
    logic signed [ WipeW-1:0] term     [  SamplesPerWord];
    logic signed [ PairW-1:0] pair_sum [SamplesPerWord/2];
    logic signed [ QuadW-1:0] quad_sum [SamplesPerWord/4];
    logic signed [OctetW-1:0] octet_sum[               2];
    for (int k = 0; k < SamplesPerWord; k++) begin
      term[k] = mask[k] ? terms[k] : WipeW'(0);
    end
    for (int k = 0; k < SamplesPerWord / 2; k++) begin
      pair_sum[k] = PairW'(term[2*k]) + PairW'(term[2*k+1]);
    end
    for (int k = 0; k < SamplesPerWord / 4; k++) begin
      quad_sum[k] = QuadW'(pair_sum[2*k]) + QuadW'(pair_sum[2*k+1]);
    end
    for (int k = 0; k < 2; k++) begin
      octet_sum[k] = OctetW'(quad_sum[2*k]) + OctetW'(quad_sum[2*k+1]);
    end
    return WordSumW'(octet_sum[0]) + WordSumW'(octet_sum[1]);
  endfunction

  logic signed [NumTaps-1:0][1:0][WordSumW-1:0] sum_before;
  logic signed [NumTaps-1:0][1:0][WordSumW-1:0] sum_after;

  always_comb begin
    for (int t = 0; t < NumTaps; t++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [WipeW-1:0] terms[SamplesPerWord];
        for (int k = 0; k < SamplesPerWord; k++) begin
          terms[k] = s5_product_q[t][k][c];
        end
        sum_before[t][c] = masked_sum(s5_before_mask_q[t], terms);
        sum_after[t][c]  = masked_sum(s5_after_mask_q[t], terms);
      end
    end
  end

  logic                                                s6_valid_q;
  lane_word_tag_t                                      s6_q;
  logic signed    [    NumTaps-1:0][1:0][WordSumW-1:0] s6_before_q;
  logic signed    [    NumTaps-1:0][1:0][WordSumW-1:0] s6_after_q;
  logic           [    NumTaps-1:0]                    s6_cross_q;
  logic                                                s6_discard_q;
  logic           [EpochCountW-1:0]                    s6_rec_epoch_q;
  logic                                                s6_latch_q;
  logic                                                s6_latch_before_q;
  logic                                                s6_ctx_early_ahead_q;
  logic                                                s6_ctx_late_behind_q;
  logic                                                s6_ctx_discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q           <= 1'b0;
      s6_q                 <= '0;
      s6_before_q          <= '0;
      s6_after_q           <= '0;
      s6_cross_q           <= '0;
      s6_discard_q         <= 1'b0;
      s6_rec_epoch_q       <= '0;
      s6_latch_q           <= 1'b0;
      s6_latch_before_q    <= 1'b0;
      s6_ctx_early_ahead_q <= 1'b0;
      s6_ctx_late_behind_q <= 1'b0;
      s6_ctx_discard_q     <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        s6_q                 <= s5_q;
        s6_before_q          <= sum_before;
        s6_after_q           <= sum_after;
        s6_cross_q           <= s5_cross_q;
        s6_discard_q         <= s5_discard_q;
        s6_rec_epoch_q       <= s5_rec_epoch_q;
        s6_latch_q           <= s5_latch_q;
        s6_latch_before_q    <= s5_latch_before_q;
        s6_ctx_early_ahead_q <= s5_ctx_early_ahead_q;
        s6_ctx_late_behind_q <= s5_ctx_late_behind_q;
        s6_ctx_discard_q     <= s5_ctx_discard_q;
      end
    end
  end

  assign sum_valid_o = s6_valid_q;
  assign writeback_info_o = '{
          last: s6_q.last,
          chan: s6_q.chan,
          gen: s6_q.gen,
          early_ahead: s6_ctx_early_ahead_q,
          late_behind: s6_ctx_late_behind_q,
          late_discard: s6_ctx_discard_q
      };

  // Stage 7: accumulators and records
  msl_lane_accum u_accum (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .valid_i                (s6_valid_q),
      .first_i                (s6_valid_q && s6_q.first),
      .ctx_i                  (job_ctx_i),
      .before_i               (s6_before_q),
      .after_i                (s6_after_q),
      .cross_i                (s6_cross_q),
      .discard_i              (s6_discard_q),
      .rec_epoch_i            (s6_rec_epoch_q),
      .cfg_after_i            (s6_q.cfg_after),
      .cfg_changed_i          (s6_q.cfg_changed),
      .latch_here_i           (s6_latch_q),
      .latch_before_boundary_i(s6_latch_before_q),
      .chan_i                 (s6_q.chan),
      .gen_i                  (s6_q.gen),
      .rec_valid_o            (rec_valid_o),
      .rec_o                  (rec_o),
      .state_o                (accum_state_o)
  );

  `MSL_ASSERT(CarrierInStep, carr_valid_i == s2_valid_q, clk_i, rst_ni)
  `MSL_ASSERT(SumStageInStep, s5_valid_q |=> s6_valid_q && s6_q == $past(s5_q), clk_i, rst_ni)
  `MSL_ASSERT(NoSumWithoutMasks, s6_valid_q |-> $past(s5_valid_q), clk_i, rst_ni)

endmodule
