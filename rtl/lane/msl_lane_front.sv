// Front of the correlator lane: job intake, ring requests and the word sequencer.
// The sequencer steps the code and carrier NCOs once per ring word, tracks the prompt
// boundary and registers each word for the datapath. When the last word has been
// summed it writes the context back with the front state of the next block.
`include "msl_assert.svh"

module msl_lane_front
  import msl_pkg::*;
  import msl_lane_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               mem_sleep_i,
    input  code_gen_cfg_t                      code_gen_cfg_i,
    input  logic                               job_valid_i,
    output logic                               job_ready_o,
    input  lane_job_t                          job_i,
    output logic                               ring_req_o,
    output ring_addr_t                         ring_addr_o,
    input  logic                               ring_gnt_i,
    input  logic                               ring_valid_i,
    input  ring_word_t                         ring_data_i,
    input  logic                               latch_valid_i,
    input  sample_index_t                      latch_sample_i,
    input  latch_id_t                          latch_id_i,
    input  latch_seq_t                         latch_seq_i,
    input  meas_hold_t      [ NumChannels-1:0] hold_i,
    input  logic                               cm_req_i,
    input  logic                               cm_we_i,
    input  logic            [CodeMemAddrW-1:0] cm_addr_i,
    input  logic            [CodeMemWordW-1:0] cm_wdata_i,
    output logic                               cm_ack_o,
    output logic            [CodeMemWordW-1:0] cm_rdata_o,
    // words to the datapath
    output logic                               word_valid_o,
    output word_info_t                         word_o,
    output logic            [  PhaseFracW-1:0] word_frac_o,
    output logic            [       Inc3W-1:0] word_inc3_o,
    output logic            [ WindowChips-1:0] window_o,
    output logic                               carr_valid_o,
    output carr_word_t                         carr_o,
    output context_t                           job_ctx_o,
    // last summed word and strobes from the datapath
    input  logic                               sum_valid_i,
    input  writeback_info_t                    writeback_info_i,
    input  context_t                           accum_state_i,
    input  logic                               rec_valid_i,
    input  logic                               slot_valid_i,
    output logic                               wb_valid_o,
    output lane_writeback_t                    wb_o,
    output logic                               spacing_refused_o,
    output chan_t                              spacing_refused_chan_o,
    output logic                               busy_o
);

  localparam int unsigned AdvanceW = 3;
  localparam int unsigned BlockShift = $clog2(BlockSamples);
  localparam int unsigned MaxJobs = 2;
  localparam int unsigned JobCountW = $clog2(MaxJobs + 1);
  localparam int unsigned ReachW = ChipW + PhaseFracW + 2;

  // Fifteen increments, from the first to the last sample of a word
  function automatic logic [Inc15W-1:0] times15(logic [NcoW-1:0] inc);
    return {inc, SampleInWordW'(0)} - Inc15W'(inc);
  endfunction

  // Job intake
  lane_front_state_e                 front_q;
  lane_job_t                         job_q;
  logic                              job_take;
  logic              [JobCountW-1:0] inflight_q;
  logic                              wb_fire;

  assign job_ready_o = (front_q == FrontIdle) || (front_q == FrontFlush);
  assign job_take    = job_valid_i && job_ready_o;

  // Prep: increments in force, multiples and the latch hit
  logic      [         NcoW-1:0] inc_start;
  logic      [         NcoW-1:0] carr_inc_start;
  logic      [         NcoW-1:0] prep_inc_q              [2];
  logic      [         NcoW-1:0] prep_carr_inc_q         [2];
  logic      [       Inc15W-1:0] prep_inc15_q            [2];
  logic      [        Inc3W-1:0] prep_inc3_q             [2];
  logic                          prep_latch_q;
  logic      [    LatchLowW-1:0] latch_low_q;
  latch_seq_t                    latch_seq_q;
  latch_id_t                     latch_id_q;
  block_t                        latch_block;
  logic                          slot_held;
  logic                          unused_latch_block_high;

  // Only the low 32 bits of the block number are compared, the width the scheduler keeps.
  // A latch sample set 2^42 or more samples away from the stream would alias.
  assign latch_block = latch_sample_i[BlockShift+:BlockW];
  assign unused_latch_block_high = ^latch_sample_i[SampleIndexW-1:BlockShift+BlockW];

  // A channel whose slot still waits for its marked record takes no new latch, so that the marker
  // and the slot always go together.
  assign slot_held = hold_i[job_q.chan].held && (hold_i[job_q.chan].gen == job_q.gen);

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
      latch_low_q         <= '0;
      latch_seq_q         <= '0;
      latch_id_q          <= '0;
    end else begin
      if (job_take) begin
        job_q <= job_i;
      end
      if (front_q == FrontPrep) begin
        prep_inc_q[0]       <= inc_start;
        prep_inc_q[1]       <= job_q.rates.code_inc;
        prep_carr_inc_q[0]  <= carr_inc_start;
        prep_carr_inc_q[1]  <= job_q.rates.carr_inc;
        prep_inc15_q[0]     <= times15(inc_start);
        prep_inc15_q[1]     <= times15(job_q.rates.code_inc);
        prep_inc3_q[0]      <= {inc_start, 1'b0} + Inc3W'(inc_start);
        prep_inc3_q[1]      <= {job_q.rates.code_inc, 1'b0} + Inc3W'(job_q.rates.code_inc);
        prep_latch_q        <= latch_valid_i && (latch_block == job_q.block) && !slot_held;
        latch_low_q         <= latch_sample_i[LatchLowW-1:0];
        latch_seq_q         <= latch_seq_i;
        latch_id_q          <= latch_id_i;
      end
    end
  end

  // Legality of the host configuration against the increment at block start
  logic       cfg_legal;
  track_cfg_t cfg_new;
  logic       cfg_differs;

  assign cfg_legal   = spacing_legal(prep_inc15_q[0], job_q.cfg_host.spacing_m1);
  assign cfg_differs = (job_q.cfg_host != job_q.ctx.cfg);
  assign cfg_new     = cfg_legal ? job_q.cfg_host : job_q.ctx.cfg;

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
  assign frac16 = {1'b0, frac_q} + {1'b0, inc_word[NcoW-SampleInWordW-1:0], SampleInWordW'(0)};
  assign frac15 = {1'b0, frac_q} + {1'b0, inc15_word[PhaseFracW-1:0]};
  assign chip16 = {1'b0, chip_q} + (ChipW + 1)'(inc_word[NcoW-1:NcoW-SampleInWordW])
      + frac16[PhaseFracW];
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
      advance_q <= AdvanceW'(inc_word[NcoW-1:NcoW-SampleInWordW]) + AdvanceW'(frac16[PhaseFracW]);
      if (has_boundary) begin
        armed_q         <= 1'b0;
        boundary_done_q <= 1'b1;
        use_new_q       <= use_new_q || (armed_q && !last_word);
        carry_rates_q   <= armed_q && last_word;
      end
    end
  end

  // Spacing in sixteenths of a chip
  track_cfg_t                          cfg_word;
  logic       [SpacingSixteenthsW-1:0] spacing_before;
  logic       [SpacingSixteenthsW-1:0] spacing_after;

  assign cfg_word = boundary_done_q ? cfg_new : job_q.ctx.cfg;
  assign spacing_before = {1'b0, cfg_word.spacing_m1} + SpacingSixteenthsW'(1);
  assign spacing_after  = has_boundary ? {1'b0, cfg_new.spacing_m1} + SpacingSixteenthsW'(1)
      : spacing_before;

  // Code generator and memory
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
      .fresh_i        (job_q.ctx.fresh || job_q.ctx.reslew),
      .base_i         (start_base),
      .lfsr1_i        (job_q.ctx.lfsr1),
      .lfsr2_i        (job_q.ctx.lfsr2),
      .ready_o        (gen_ready),
      .advance_i      (gen_advance),
      .advance_chips_i(advance_q),
      .window_o       (window_o),
      .lfsr1_o        (gen_lfsr1),
      .lfsr2_o        (gen_lfsr2),
      .mem_req_o      (mem_req),
      .mem_addr_o     (mem_addr),
      .mem_data_i     (mem_data)
  );

  msl_code_mem u_code_mem (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mem_sleep_i(mem_sleep_i),
      .rd_req_i   (mem_req),
      .rd_addr_i  (mem_addr),
      .rd_data_o  (mem_data),
      .cm_req_i   (cm_req_i),
      .cm_we_i    (cm_we_i),
      .cm_addr_i  (cm_addr_i),
      .cm_wdata_i (cm_wdata_i),
      .cm_ack_o   (cm_ack_o),
      .cm_rdata_o (cm_rdata_o)
  );

  // Carrier NCO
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
      .valid_o       (carr_valid_o),
      .octant_o      (octant),
      .sample_phase_o(carr_sample_phase),
      .cycle_delta_o (carr_cycle_delta),
      .word_cycles_o (carr_word_cycles),
      .word_inc_o    (carr_word_inc),
      .phase_o       (carr_phase_next),
      .cycles_o      (carr_cycles_next),
      .inc_o         (carr_inc_next)
  );

  assign carr_o = '{
          octant: octant,
          sample_phase: carr_sample_phase,
          cycle_delta: carr_cycle_delta,
          word_cycles: carr_word_cycles,
          word_inc: carr_word_inc
      };

  // Stage 1 registers: one word from the sequencer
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
        s1_q.latch <= prep_latch_q
            && (word_count_q[WordInBlockW-1:0] == latch_low_q[BlockShift-1:SampleInWordW]);
        s1_q.latch_low <= latch_low_q;
        s1_q.latch_seq <= latch_seq_q;
        s1_q.latch_id <= latch_id_q;
      end
    end
  end

  assign word_valid_o = s1_valid_q;
  assign word_o       = s1_q;
  assign word_frac_o  = s1_frac_q;
  assign word_inc3_o  = s1_inc3_q;
  assign job_ctx_o    = job_q.ctx;

  // Front state of the next block, taken when the sequencer has passed word 63
  lane_front_state_t                      front_state_q;
  logic                                   front_snap_q;
  logic              [ChipW+PhaseFracW:0] span_q;
  logic              [        ReachW-1:0] reach;
  logic              [          NcoW-1:0] next_inc;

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
        span_q <= {next_inc, BlockShift'(0)} - (ChipW + PhaseFracW + 1)'(next_inc);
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
      last_accumulated_q <= sum_valid_i && writeback_info_i.last;
      wb_valid_o         <= wb_fire;
      if (sum_valid_i && writeback_info_i.last) begin
        s7_chan_q <= writeback_info_i.chan;
        s7_gen_q  <= writeback_info_i.gen;
      end
      if (wb_fire) begin
        wb_o.chan <= s7_chan_q;
        wb_o.gen <= s7_gen_q;
        wb_o.ctx <= accum_state_i;
        wb_o.ctx.code_phase <= front_state_q.code_phase;
        wb_o.ctx.code_inc <= front_state_q.code_inc;
        wb_o.ctx.carr_phase <= front_state_q.carr_phase;
        wb_o.ctx.carr_inc <= front_state_q.carr_inc;
        wb_o.ctx.carr_cycles <= front_state_q.carr_cycles;
        wb_o.ctx.lfsr1 <= front_state_q.lfsr1;
        wb_o.ctx.lfsr2 <= front_state_q.lfsr2;
        wb_o.ctx.fresh <= 1'b0;
        wb_o.ctx.reslew <= 1'b0;
        wb_o.ctx.early_ahead <= writeback_info_i.early_ahead;
        wb_o.ctx.prompt_behind <= front_state_q.prompt_behind;
        wb_o.ctx.late_behind <= writeback_info_i.late_behind;
        wb_o.ctx.late_discard <= writeback_info_i.late_discard;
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
      inflight_q <= inflight_q + JobCountW'(job_take) - JobCountW'(wb_fire);
    end
  end

  assign busy_o = (inflight_q != '0) || wb_valid_o || rec_valid_i || slot_valid_i
      || spacing_refused_o || cm_ack_o;
  `MSL_ASSERT_HANDSHAKE(RingRequest, ring_req_o, ring_gnt_i, ring_addr_o, clk_i, rst_ni)
  `MSL_ASSERT(WordsOnlyWhenRequested, ring_valid_i |-> front_q == FrontRun, clk_i, rst_ni)
  `MSL_ASSERT(OneBoundaryPerBlock, word_in && boundary_done_q |-> !has_boundary, clk_i, rst_ni)
  `MSL_ASSERT(AtMostTwoJobs, inflight_q <= JobCountW'(MaxJobs), clk_i, rst_ni)
  `MSL_ASSERT(WriteBackIsStrobe, wb_valid_o |=> !wb_valid_o, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(JobReadyKnown, job_ready_o, clk_i, rst_ni)
  `MSL_ASSERT(WriteBackAfterLastSum, sum_valid_i && writeback_info_i.last |=> wb_fire, clk_i,
              rst_ni)

endmodule
