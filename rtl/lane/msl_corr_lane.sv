// Correlator lane: one 1,024-sample block of one channel per job, 16 samples per cycle.
// A word sequencer steps the code and carrier NCOs once per ring word and tracks the
// prompt boundary. Later stages expand the 16 sample phases, split each tap's products
// at that tap's own epoch crossing, and hand the split sums to the accumulators. The
// next job is taken while the last words of the current one are still in the pipeline.
`include "msl_assert.svh"

module msl_corr_lane
  import msl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  sample_fmt_e                        format_i,
    input  code_gen_cfg_t                      code_gen_cfg_i,
    input  logic                               job_valid_i,
    output logic                               job_ready_o,
    input  lane_job_t                          job_i,
    output logic                               ring_req_o,
    output ring_addr_t                         ring_addr_o,
    input  logic                               ring_gnt_i,
    input  logic                               ring_valid_i,
    input  ring_word_t                         ring_data_i,
    output logic                               wb_valid_o,
    output lane_writeback_t                    wb_o,
    output logic                               rec_valid_o,
    output epoch_rec_t                         rec_o,
    input  logic                               latch_valid_i,
    input  sample_index_t                      latch_sample_i,
    input  logic            [            15:0] latch_seq_i,
    output logic                               slot_valid_o,
    output meas_slot_t                         slot_o,
    output logic                               spacing_refused_o,
    output chan_t                              spacing_refused_chan_o,
    output logic                               busy_o,
    input  logic                               cm_req_i,
    input  logic                               cm_we_i,
    input  logic            [CodeMemAddrW-1:0] cm_addr_i,
    input  logic            [CodeMemWordW-1:0] cm_wdata_i,
    output logic                               cm_ack_o,
    output logic            [CodeMemWordW-1:0] cm_rdata_o
);

  localparam int unsigned NumTaps = 3;
  localparam int unsigned WindowChips = 6;
  localparam int unsigned AdvanceW = 3;
  localparam int unsigned Inc15W = NcoW + 4;
  localparam int unsigned Inc3W = NcoW + 2;
  localparam int unsigned SampleSumW = PhaseFracW + 5;
  localparam int unsigned SixteenthW = 10;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned WipeW = 5;
  localparam int unsigned WordSumW = 9;
  localparam int unsigned CycleDeltaW = 6;
  localparam int unsigned LegalLimitBit = 34;
  localparam int unsigned SpacingShift = 29;
  localparam int unsigned ChipSixteenths = 16;
  localparam int unsigned SixteenthShift = $clog2(ChipSixteenths);
  localparam int unsigned BlockShift = $clog2(BlockSamples);
  localparam int unsigned ReachW = ChipW + PhaseFracW + 2;

  typedef enum logic [2:0] {
    FrontIdle,
    FrontPrep,
    FrontLoad,
    FrontRun,
    FrontFlush
  } front_state_e;

  typedef logic signed [1:0] rel_t;

  // Job intake
  front_state_e       front_q;
  lane_job_t          job_q;
  logic               job_take;
  logic         [1:0] inflight_q;
  logic               wb_fire;

  assign job_ready_o = (front_q == FrontIdle) || (front_q == FrontFlush);
  assign job_take    = job_valid_i && job_ready_o;

  // Prep: increments in force, multiples and the latch hit
  logic   [         NcoW-1:0] inc_start;
  logic   [         NcoW-1:0] carr_inc_start;
  logic   [         NcoW-1:0] prep_inc_q              [2];
  logic   [         NcoW-1:0] prep_carr_inc_q         [2];
  logic   [       Inc15W-1:0] prep_inc15_q            [2];
  logic   [        Inc3W-1:0] prep_inc3_q             [2];
  logic                       prep_latch_q;
  logic   [ WordInBlockW-1:0] prep_latch_word_q;
  logic   [SampleInWordW-1:0] prep_latch_sample_q;
  logic   [             15:0] latch_seq_q;
  block_t                     latch_block;
  logic                       unused_latch_block_high;

  // Only the low 32 bits of the block number are compared, the width the scheduler keeps.
  // A latch sample set 2^42 or more samples away from the stream would alias.
  assign latch_block = latch_sample_i[BlockShift+:BlockW];
  assign unused_latch_block_high = ^latch_sample_i[SampleIndexW-1:BlockShift+BlockW];

  assign inc_start = job_q.ctx.rates_pending ? job_q.ctx.rates_next.code_inc : job_q.ctx.code_inc;
  assign carr_inc_start = job_q.ctx.rates_pending ? job_q.ctx.rates_next.carr_inc
      : job_q.ctx.carr_inc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q               <= '0;
      prep_inc_q          <= '{default: '0};
      prep_carr_inc_q     <= '{default: '0};
      prep_inc15_q        <= '{default: '0};
      prep_inc3_q         <= '{default: '0};
      prep_latch_q        <= 1'b0;
      prep_latch_word_q   <= '0;
      prep_latch_sample_q <= '0;
      latch_seq_q         <= '0;
    end else begin
      if (job_take) begin
        job_q <= job_i;
      end
      if (front_q == FrontPrep) begin
        prep_inc_q[0]       <= inc_start;
        prep_inc_q[1]       <= job_q.rates.code_inc;
        prep_carr_inc_q[0]  <= carr_inc_start;
        prep_carr_inc_q[1]  <= job_q.rates.carr_inc;
        prep_inc15_q[0]     <= {inc_start, 4'b0} - Inc15W'(inc_start);
        prep_inc15_q[1]     <= {job_q.rates.code_inc, 4'b0} - Inc15W'(job_q.rates.code_inc);
        prep_inc3_q[0]      <= {inc_start, 1'b0} + Inc3W'(inc_start);
        prep_inc3_q[1]      <= {job_q.rates.code_inc, 1'b0} + Inc3W'(job_q.rates.code_inc);
        prep_latch_q        <= latch_valid_i && (latch_block == job_q.block);
        prep_latch_word_q   <= latch_sample_i[BlockShift-1:SampleInWordW];
        prep_latch_sample_q <= latch_sample_i[SampleInWordW-1:0];
        latch_seq_q         <= latch_seq_i;
      end
    end
  end

  // Legality of the host configuration against the increment at block start
  localparam logic [LegalLimitBit+2:0] LegalLimit = (LegalLimitBit + 3)'(1) << LegalLimitBit;

  logic       [LegalLimitBit+2:0] legal_sum;
  logic                           cfg_legal;
  track_cfg_t                     cfg_new;
  logic                           cfg_differs;

  assign legal_sum = (LegalLimitBit + 3)'(prep_inc15_q[0])
      + ((LegalLimitBit + 3)'(job_q.cfg_host.spacing_m1) + 1'b1 << SpacingShift);
  assign cfg_legal = (legal_sum < LegalLimit);
  assign cfg_differs = (job_q.cfg_host != job_q.ctx.cfg);
  assign cfg_new = cfg_legal ? job_q.cfg_host : job_q.ctx.cfg;

  // Front state machine and ring requests
  logic                  gen_ready;
  logic [WordInBlockW:0] req_count_q;
  logic [WordInBlockW:0] word_count_q;
  logic                  word_in;
  logic                  last_word;

  assign word_in = ring_valid_i && (front_q == FrontRun);
  assign last_word = (word_count_q == (WordInBlockW + 1)'(WordsPerBlock - 1));
  assign ring_req_o  = (front_q == FrontRun) && gen_ready
      && (req_count_q < (WordInBlockW + 1)'(WordsPerBlock));
  assign ring_addr_o = {job_q.block[RingAddrW-WordInBlockW-1:0], req_count_q[WordInBlockW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q      <= FrontIdle;
      req_count_q  <= '0;
      word_count_q <= '0;
    end else begin
      unique case (front_q)
        FrontIdle, FrontFlush: front_q <= job_take ? FrontPrep : FrontIdle;
        FrontPrep:             front_q <= FrontLoad;
        FrontLoad:             front_q <= FrontRun;
        FrontRun: begin
          if (word_in && last_word) begin
            front_q <= FrontFlush;
          end
        end
        default:               front_q <= FrontIdle;
      endcase
      if (front_q == FrontLoad) begin
        req_count_q  <= '0;
        word_count_q <= '0;
      end else begin
        if (ring_req_o && ring_gnt_i) begin
          req_count_q <= req_count_q + 1'b1;
        end
        if (word_in) begin
          word_count_q <= word_count_q + 1'b1;
        end
      end
    end
  end

  // Word sequencer
  logic  [ PhaseFracW-1:0] frac_q;
  chip_t                   chip_q;
  logic  [EpochCountW-1:0] epoch_q;
  logic                    bstart_q;
  logic                    use_new_q;
  logic                    armed_q;
  logic                    boundary_done_q;
  logic                    carry_rates_q;
  logic  [   AdvanceW-1:0] advance_q;

  logic  [       NcoW-1:0] inc_word;
  logic  [     Inc15W-1:0] inc15_word;
  logic  [   PhaseFracW:0] frac16;
  logic  [   PhaseFracW:0] frac15;
  logic  [        ChipW:0] chip16;
  logic  [        ChipW:0] chip15;
  logic                    wrap16;
  logic                    has15;
  logic                    has_boundary;
  logic                    switch_rates;
  logic  [        ChipW:0] length;

  assign length = {1'b0, code_gen_cfg_i.length};
  assign inc_word = prep_inc_q[use_new_q];
  assign inc15_word = prep_inc15_q[use_new_q];
  assign frac16 = {1'b0, frac_q} + {1'b0, inc_word[NcoW-5:0], 4'b0};
  assign frac15 = {1'b0, frac_q} + {1'b0, inc15_word[PhaseFracW-1:0]};
  assign chip16 = {1'b0, chip_q} + (ChipW + 1)'(inc_word[NcoW-1:NcoW-4]) + frac16[PhaseFracW];
  assign chip15     = {1'b0, chip_q} + (ChipW + 1)'(inc15_word[Inc15W-1:PhaseFracW])
      + frac15[PhaseFracW];
  assign wrap16 = (chip16 >= length);
  assign has15 = (chip15 >= length);
  assign has_boundary = bstart_q || has15;
  assign switch_rates = word_in && has_boundary && armed_q && !last_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q          <= '0;
      chip_q          <= '0;
      epoch_q         <= '0;
      bstart_q        <= 1'b0;
      use_new_q       <= 1'b0;
      armed_q         <= 1'b0;
      boundary_done_q <= 1'b0;
      carry_rates_q   <= 1'b0;
      advance_q       <= '0;
    end else if (front_q == FrontLoad) begin
      frac_q          <= job_q.ctx.code_phase.frac;
      chip_q          <= job_q.ctx.code_phase.chip;
      epoch_q         <= job_q.ctx.epoch_count;
      bstart_q        <= job_q.ctx.prompt_behind;
      use_new_q       <= 1'b0;
      armed_q         <= 1'b1;
      boundary_done_q <= 1'b0;
      carry_rates_q   <= 1'b0;
      advance_q       <= '0;
    end else if (word_in) begin
      frac_q    <= frac16[PhaseFracW-1:0];
      chip_q    <= wrap16 ? ChipW'(chip16 - length) : chip16[ChipW-1:0];
      epoch_q   <= epoch_q + EpochCountW'(wrap16);
      bstart_q  <= wrap16 && !has15;
      advance_q <= AdvanceW'(inc_word[NcoW-1:NcoW-4]) + AdvanceW'(frac16[PhaseFracW]);
      if (has_boundary) begin
        armed_q         <= 1'b0;
        boundary_done_q <= 1'b1;
        use_new_q       <= use_new_q || (armed_q && !last_word);
        carry_rates_q   <= armed_q && last_word;
      end
    end
  end

  // Spacing in sixteenths of a chip
  track_cfg_t       cfg_word;
  logic       [3:0] spacing_before;
  logic       [3:0] spacing_after;

  assign cfg_word       = boundary_done_q ? cfg_new : job_q.ctx.cfg;
  assign spacing_before = {1'b0, cfg_word.spacing_m1} + 4'd1;
  assign spacing_after  = has_boundary ? {1'b0, cfg_new.spacing_m1} + 4'd1 : spacing_before;

  // Code generator and memory
  logic  [ WindowChips-1:0] window;
  logic  [       LfsrW-1:0] gen_lfsr1;
  logic  [       LfsrW-1:0] gen_lfsr2;
  logic                     mem_req;
  logic  [CodeMemAddrW-1:0] mem_addr;
  logic  [CodeMemWordW-1:0] mem_data;
  logic                     gen_advance;
  chip_t                    start_base;

  assign start_base  = (job_q.ctx.code_phase.chip == '0) ? ChipW'(length - 1'b1)
      : job_q.ctx.code_phase.chip - 1'b1;
  assign gen_advance = word_in || (front_q == FrontFlush);

  msl_code_gen u_code_gen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (code_gen_cfg_i),
      .load_i         (front_q == FrontLoad),
      .code_cfg_i     (job_q.code_cfg),
      .fresh_i        (job_q.ctx.fresh),
      .base_i         (start_base),
      .lfsr1_i        (job_q.ctx.lfsr1),
      .lfsr2_i        (job_q.ctx.lfsr2),
      .ready_o        (gen_ready),
      .advance_i      (gen_advance),
      .advance_chips_i(advance_q),
      .window_o       (window),
      .lfsr1_o        (gen_lfsr1),
      .lfsr2_o        (gen_lfsr2),
      .mem_req_o      (mem_req),
      .mem_addr_o     (mem_addr),
      .mem_data_i     (mem_data)
  );

  msl_code_mem u_code_mem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_req_i  (mem_req),
      .rd_addr_i (mem_addr),
      .rd_data_o (mem_data),
      .cm_req_i  (cm_req_i),
      .cm_we_i   (cm_we_i),
      .cm_addr_i (cm_addr_i),
      .cm_wdata_i(cm_wdata_i),
      .cm_ack_o  (cm_ack_o),
      .cm_rdata_o(cm_rdata_o)
  );

  // Carrier NCO
  logic                                       carr_valid;
  logic [SamplesPerWord-1:0][      TrigW-1:0] octant;
  logic [SamplesPerWord-1:0][       NcoW-1:0] carr_sample_phase;
  logic [SamplesPerWord-1:0][CycleDeltaW-1:0] carr_cycle_delta;
  logic [          NcoW-1:0]                  carr_word_cycles;
  logic [          NcoW-1:0]                  carr_word_inc;
  logic [          NcoW-1:0]                  carr_phase_next;
  logic [          NcoW-1:0]                  carr_cycles_next;
  logic [          NcoW-1:0]                  carr_inc_next;

  msl_carrier_nco u_carrier_nco (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (front_q == FrontLoad),
      .phase_i       (job_q.ctx.carr_phase),
      .cycles_i      (job_q.ctx.carr_cycles),
      .inc_i         (prep_carr_inc_q[0]),
      .next_inc_i    (prep_carr_inc_q[1]),
      .advance_i     (word_in),
      .switch_i      (switch_rates),
      .valid_o       (carr_valid),
      .octant_o      (octant),
      .sample_phase_o(carr_sample_phase),
      .cycle_delta_o (carr_cycle_delta),
      .word_cycles_o (carr_word_cycles),
      .word_inc_o    (carr_word_inc),
      .phase_o       (carr_phase_next),
      .cycles_o      (carr_cycles_next),
      .inc_o         (carr_inc_next)
  );

  // Stage 1 registers: one word from the sequencer
  typedef struct packed {
    ring_word_t data;
    logic first;
    logic last;
    chip_t chip;
    logic [EpochCountW-1:0] epoch;
    logic bstart;
    logic boundary;
    logic wrap16;
    logic [NcoW-1:0] inc;
    logic [3:0] spacing_before;
    logic [3:0] spacing_after;
    track_cfg_t cfg_after;
    logic cfg_changed;
    chan_t chan;
    gen_t gen;
    logic latch;
    logic [SampleInWordW-1:0] latch_sample;
    logic [15:0] latch_seq;
  } word_info_t;

  // Fields of a word that the accumulators still need
  typedef struct packed {
    logic first;
    logic last;
    track_cfg_t cfg_after;
    logic cfg_changed;
    chan_t chan;
    gen_t gen;
  } word_tag_t;

  logic                        s1_valid_q;
  word_info_t                  s1_q;
  logic       [PhaseFracW-1:0] s1_frac_q;
  logic       [     Inc3W-1:0] s1_inc3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      s1_frac_q  <= '0;
      s1_inc3_q  <= '0;
    end else begin
      s1_valid_q <= word_in;
      if (word_in) begin
        s1_q.data <= ring_data_i;
        s1_q.first <= (word_count_q == '0);
        s1_q.last <= last_word;
        s1_frac_q <= frac_q;
        s1_q.chip <= chip_q;
        s1_q.epoch <= epoch_q;
        s1_q.bstart <= bstart_q;
        s1_q.boundary <= has_boundary;
        s1_q.wrap16 <= wrap16;
        s1_q.inc <= inc_word;
        s1_inc3_q <= prep_inc3_q[use_new_q];
        s1_q.spacing_before <= spacing_before;
        s1_q.spacing_after <= spacing_after;
        s1_q.cfg_after <= has_boundary ? cfg_new : cfg_word;
        s1_q.cfg_changed <= has_boundary && cfg_legal && cfg_differs;
        s1_q.chan <= job_q.chan;
        s1_q.gen <= job_q.gen;
        s1_q.latch <= prep_latch_q && (word_count_q[WordInBlockW-1:0] == prep_latch_word_q);
        s1_q.latch_sample <= prep_latch_sample_q;
        s1_q.latch_seq <= latch_seq_q;
      end
    end
  end

  // Stage 2: fraction plus 0..3 increments, distance to the end of the code
  logic                         s2_valid_q;
  word_info_t                   s2_q;
  logic       [      Inc3W-1:0] s2_inc3_q;
  logic       [ SampleSumW-1:0] s2_low_q    [4];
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
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_q        <= s1_q;
        s2_inc3_q   <= s1_inc3_q;
        s2_low_q[0] <= SampleSumW'(s1_frac_q);
        s2_low_q[1] <= SampleSumW'(s1_frac_q) + SampleSumW'(s1_q.inc);
        s2_low_q[2] <= SampleSumW'(s1_frac_q) + SampleSumW'({s1_q.inc, 1'b0});
        s2_low_q[3] <= SampleSumW'(s1_frac_q) + SampleSumW'(s1_inc3_q);
        s2_to_end_q <= length - {1'b0, s1_q.chip};
        s2_window_q <= window;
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
  logic       [    SampleSumW-1:0]            quad             [             4];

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
        s3_octant_q <= octant;
        for (int k = 0; k < SamplesPerWord; k++) begin
          s3_phase_q[k] <= s2_low_q[k%4] + quad[k/4];
        end
        // Carrier state of the latch sample only
        s3_carr_phase_q  <= carr_sample_phase[s2_q.latch_sample];
        s3_carr_delta_q  <= carr_cycle_delta[s2_q.latch_sample];
        s3_carr_cycles_q <= carr_word_cycles;
        s3_carr_inc_q    <= carr_word_inc;
      end
    end
  end

  // Stage 4: boundary sample, tap offsets in the window, wipe-off
  logic        [SamplesPerWord-1:0] prompt_wrap;
  logic        [SamplesPerWord-1:0] after_boundary;
  logic        [       OffsetW-1:0] offset         [       NumTaps][SamplesPerWord];
  logic signed [         WipeW-1:0] wiped          [SamplesPerWord][             2];

  function automatic logic signed [2:0] sample_value(logic sign, logic mag, sample_fmt_e format);
    logic signed [2:0] value;
    value = (mag && format != FmtReal1) ? 3'sd3 : 3'sd1;
    return sign ? -value : value;
  endfunction

  function automatic logic signed [2:0] cos_table(logic [TrigW-1:0] octant_value);
    unique case (octant_value)
      3'd0, 3'd7: return 3'sd2;
      3'd1, 3'd6: return 3'sd1;
      3'd2, 3'd5: return -3'sd1;
      default:    return -3'sd2;
    endcase
  endfunction

  function automatic logic signed [2:0] sin_table(logic [TrigW-1:0] octant_value);
    unique case (octant_value)
      3'd0, 3'd3: return 3'sd1;
      3'd1, 3'd2: return 3'sd2;
      3'd4, 3'd7: return -3'sd1;
      default:    return -3'sd2;
    endcase
  endfunction

  always_comb begin
    for (int k = 0; k < SamplesPerWord; k++) begin
      logic        [SixteenthW-1:0] sixteenths;
      logic        [           3:0] spacing;
      logic signed [           2:0] value_i;
      logic signed [           2:0] value_q;
      logic signed [           2:0] cos_value;
      logic signed [           2:0] sin_value;
      logic                         blanked;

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
      cos_value = cos_table(s3_octant_q[k]);
      sin_value = sin_table(s3_octant_q[k]);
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
      if (after_boundary[k]) boundary_sample = SampleInWordW'(k);
    end
  end

  assign latch_before_boundary = s3_q.boundary && (s3_q.latch_sample < boundary_sample);
  assign latch_phase = s3_phase_q[s3_q.latch_sample];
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
        slot_o.latch_seq <= s3_q.latch_seq;
        slot_o.code_phase.chip <= prompt_wrap[s3_q.latch_sample] ? ChipW'(latch_chip - length)
            : latch_chip[ChipW-1:0];
        slot_o.code_phase.frac <= latch_phase[PhaseFracW-1:0];
        slot_o.epoch_count     <= s3_q.epoch + EpochCountW'(prompt_wrap[s3_q.latch_sample]
            && !s3_q.bstart);
        slot_o.carr_phase <= s3_carr_phase_q;
        slot_o.carr_cycles <= s3_carr_cycles_q + NcoW'(signed'(s3_carr_delta_q));
        slot_o.code_inc <= s3_q.inc;
        slot_o.carr_inc <= s3_carr_inc_q;
      end
    end
  end

  // Stage 4 registers
  logic                          s4_valid_q;
  word_tag_t                     s4_q;
  chip_t                         s4_chip_q;
  logic        [EpochCountW-1:0] s4_epoch_q;
  logic                          s4_wrap16_q;
  logic        [    OffsetW-1:0] s4_offset_q       [       NumTaps][SamplesPerWord];
  logic signed [      WipeW-1:0] s4_wiped_q        [SamplesPerWord][             2];
  logic        [        ChipW:0] s4_to_end_q;
  logic        [WindowChips-1:0] s4_window_q;
  logic                          s4_latch_q;
  logic                          s4_latch_before_q;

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
      if (job_q.ctx.fresh) begin
        for (int t = 0; t < NumTaps; t++) acc_rel[t] = rel[t][0];
        discard = (rel[TapLate][0] == -2'sd1);
      end else begin
        acc_rel[TapEarly]  = job_q.ctx.early_ahead ? 2'sd1 : 2'sd0;
        acc_rel[TapPrompt] = job_q.ctx.prompt_behind ? -2'sd1 : 2'sd0;
        acc_rel[TapLate]   = job_q.ctx.late_behind ? -2'sd1 : 2'sd0;
        discard            = job_q.ctx.late_discard;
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
  word_tag_t s5_q;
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
        s5_ctx_early_ahead_q <= (rel[TapEarly][SamplesPerWord-1] - rel_t'(s4_wrap16_q)) == 2'sd1;
        s5_ctx_late_behind_q <= (rel[TapLate][SamplesPerWord-1] - rel_t'(s4_wrap16_q)) == -2'sd1;
        s5_ctx_discard_q     <= discard && !(|after_mask[TapLate]);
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

  logic                                             s6_valid_q;
  word_tag_t                                        s6_q;
  logic signed [    NumTaps-1:0][1:0][WordSumW-1:0] s6_before_q;
  logic signed [    NumTaps-1:0][1:0][WordSumW-1:0] s6_after_q;
  logic        [    NumTaps-1:0]                    s6_cross_q;
  logic                                             s6_discard_q;
  logic        [EpochCountW-1:0]                    s6_rec_epoch_q;
  logic                                             s6_latch_q;
  logic                                             s6_latch_before_q;
  logic                                             s6_ctx_early_ahead_q;
  logic                                             s6_ctx_late_behind_q;
  logic                                             s6_ctx_discard_q;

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

  // Stage 7: accumulators and records
  context_t accum_state;

  msl_lane_accum u_accum (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .valid_i                (s6_valid_q),
      .first_i                (s6_valid_q && s6_q.first),
      .ctx_i                  (job_q.ctx),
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
      .state_o                (accum_state)
  );

  // Front state of the next block, taken when the sequencer has passed word 63
  typedef struct packed {
    code_phase_t code_phase;
    logic [NcoW-1:0] code_inc;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_inc;
    logic [NcoW-1:0] carr_cycles;
    logic [LfsrW-1:0] lfsr1;
    logic [LfsrW-1:0] lfsr2;
    logic prompt_behind;
    logic [EpochCountW-1:0] epoch_count;
    logic rates_pending;
    rates_t rates_next;
  } front_state_t;

  front_state_t                      front_state_q;
  logic                              front_snap_q;
  logic         [ChipW+PhaseFracW:0] span_q;
  logic         [        ReachW-1:0] reach;
  logic         [          NcoW-1:0] next_inc;

  assign next_inc = front_state_q.rates_pending ? front_state_q.rates_next.code_inc
      : front_state_q.code_inc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_state_q <= '0;
      front_snap_q  <= 1'b0;
      span_q        <= '0;
    end else begin
      front_snap_q <= (front_q == FrontFlush);
      if (front_snap_q) begin
        span_q <= {next_inc, 10'b0} - (ChipW + PhaseFracW + 1)'(next_inc);
      end
      if (front_q == FrontFlush) begin
        front_state_q                 <= '0;
        front_state_q.code_phase.chip <= chip_q;
        front_state_q.code_phase.frac <= frac_q;
        front_state_q.code_inc        <= inc_word;
        front_state_q.carr_phase      <= carr_phase_next;
        front_state_q.carr_cycles     <= carr_cycles_next;
        front_state_q.carr_inc        <= carr_inc_next;
        front_state_q.epoch_count     <= epoch_q;
        front_state_q.prompt_behind   <= bstart_q;
        front_state_q.rates_pending   <= carry_rates_q;
        front_state_q.rates_next      <= carry_rates_q ? job_q.rates : '0;
      end
      if (front_snap_q) begin
        front_state_q.lfsr1 <= gen_lfsr1;
        front_state_q.lfsr2 <= gen_lfsr2;
      end
    end
  end

  // Next block holds a boundary at its first sample or at one of samples 1..1023
  assign reach = {1'b0, front_state_q.code_phase} + {1'b0, span_q};

  // Write-back when the last word leaves the accumulators
  logic  last_accumulated_q;
  chan_t s7_chan_q;
  gen_t  s7_gen_q;

  assign wb_fire = last_accumulated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_accumulated_q <= 1'b0;
      wb_valid_o         <= 1'b0;
      wb_o               <= '0;
      s7_chan_q          <= '0;
      s7_gen_q           <= '0;
    end else begin
      last_accumulated_q <= s6_valid_q && s6_q.last;
      wb_valid_o         <= wb_fire;
      if (s6_valid_q && s6_q.last) begin
        s7_chan_q <= s6_q.chan;
        s7_gen_q  <= s6_q.gen;
      end
      if (wb_fire) begin
        wb_o.chan <= s7_chan_q;
        wb_o.gen <= s7_gen_q;
        wb_o.ctx <= accum_state;
        wb_o.ctx.code_phase <= front_state_q.code_phase;
        wb_o.ctx.code_inc <= front_state_q.code_inc;
        wb_o.ctx.carr_phase <= front_state_q.carr_phase;
        wb_o.ctx.carr_inc <= front_state_q.carr_inc;
        wb_o.ctx.carr_cycles <= front_state_q.carr_cycles;
        wb_o.ctx.lfsr1 <= front_state_q.lfsr1;
        wb_o.ctx.lfsr2 <= front_state_q.lfsr2;
        wb_o.ctx.fresh <= 1'b0;
        wb_o.ctx.early_ahead <= s6_ctx_early_ahead_q;
        wb_o.ctx.prompt_behind <= front_state_q.prompt_behind;
        wb_o.ctx.late_behind <= s6_ctx_late_behind_q;
        wb_o.ctx.late_discard <= s6_ctx_discard_q;
        wb_o.ctx.epoch_count <= front_state_q.epoch_count;
        wb_o.ctx.rates_pending <= front_state_q.rates_pending;
        wb_o.ctx.rates_next <= front_state_q.rates_next;
        wb_o.next_has_epoch <= front_state_q.prompt_behind
            || (reach >= ReachW'({length, PhaseFracW'(0)}));
        wb_o.next_epoch <= front_state_q.epoch_count + EpochCountW'(!front_state_q.prompt_behind);
      end
    end
  end

  // Spacing refusal at the boundary that would have applied it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_refused_o      <= 1'b0;
      spacing_refused_chan_o <= '0;
    end else begin
      spacing_refused_o <= word_in && has_boundary && cfg_differs && !cfg_legal;
      if (word_in && has_boundary) begin
        spacing_refused_chan_o <= job_q.chan;
      end
    end
  end

  // Jobs in flight, for the clock-gate enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(job_take) - 2'(wb_fire);
    end
  end

  assign busy_o = (inflight_q != '0) || wb_valid_o || rec_valid_o || slot_valid_o
      || spacing_refused_o || cm_ack_o;

  `MSL_ASSERT_HANDSHAKE(RingRequest, ring_req_o, ring_gnt_i, ring_addr_o, clk_i, rst_ni)
  `MSL_ASSERT(WordsOnlyWhenRequested, ring_valid_i |-> front_q == FrontRun, clk_i, rst_ni)
  `MSL_ASSERT(OneBoundaryPerBlock, word_in && boundary_done_q |-> !has_boundary, clk_i, rst_ni)
  `MSL_ASSERT(AtMostTwoJobs, inflight_q <= 2'd2, clk_i, rst_ni)
  `MSL_ASSERT(WriteBackIsStrobe, wb_valid_o |=> !wb_valid_o, clk_i, rst_ni)
  `MSL_ASSERT(StrobesNeedBusy, (wb_valid_o || rec_valid_o || slot_valid_o) |-> busy_o, clk_i,
              rst_ni)
  `MSL_ASSERT_KNOWN(JobReadyKnown, job_ready_o, clk_i, rst_ni)
  `MSL_ASSERT(CarrierInStep, carr_valid == s2_valid_q, clk_i, rst_ni)
  `MSL_ASSERT(SumStageInStep, s5_valid_q |=> s6_valid_q && s6_q == $past(s5_q), clk_i, rst_ni)
  `MSL_ASSERT(NoSumWithoutMasks, s6_valid_q |-> $past(s5_valid_q), clk_i, rst_ni)
  `MSL_ASSERT(WriteBackAfterLastSum, s6_valid_q && s6_q.last |=> wb_fire, clk_i, rst_ni)

endmodule
