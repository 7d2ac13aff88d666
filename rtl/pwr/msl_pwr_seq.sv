// Duty-cycle sequencer and memory sleep groups
//
// In ON we wait for the writer to reach the candidate block, then either postpone by one block
// or take the latch samples and settings of that cycle into a three-stage pipeline that decides
// the next off interval. SLEEP waits until the scheduler has put every channel to sleep, OFF
// keeps the ring and tracking memories asleep until the writer reaches the on block, and WAKE
// waits for the scheduler to propagate the sleeping channels. The sequencer runs on its own
// gate, which opens only in the cycles in which one of its flops would change.
`include "msl_assert.svh"

module msl_pwr_seq
  import msl_pkg::*;
  import msl_pwr_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          test_mode_i,
    input  pwr_cfg_t      cfg_i,
    input  logic          duty_set_i,
    input  block_t        write_block_i,
    input  logic          fe_enable_cfg_i,
    input  logic          meas_enable_i,
    input  sample_index_t latch_sample_i,
    input  sample_index_t latch_after_i,
    input  logic          acq_busy_i,
    input  logic          acq_access_i,
    input  logic          rs_armed_i,
    input  logic          sched_asleep_i,
    input  logic          units_idle_i,
    input  logic          sched_prop_done_i,
    input  logic          sched_ring_wake_i,
    input  logic          mem_wake_req_i,
    output pwr_state_e    state_o,
    output block_t        off_block_o,
    output block_t        wake_block_o,
    output logic          fe_enable_o,
    output pwr_sched_t    sched_o,
    output mem_sleep_t    mem_sleep_o,
    output mem_awake_t    mem_settled_o,
    output logic          mem_awake_o,
    output logic          ring_write_hold_o,
    output logic          wake_irq_o,
    output logic          on_o
);

  localparam int unsigned BlockShift = $clog2(BlockSamples);
  localparam int unsigned LatchBlockLsb = BlockShift;
  localparam int unsigned DiffW = BlockW + BlockShift + 2;
  localparam int unsigned RelW = DiffW - BlockShift;
  localparam int unsigned SpanW = OffBlocksW + 1;
  localparam int unsigned SettleW = $clog2(MemWakeCycles + 1);
  localparam int unsigned IdleW = $clog2(AcqIdleCycles);
  localparam int unsigned AwakeW = $clog2(MemWakeCycles + 2);
  localparam int unsigned DecideStages = 3;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [RelW-1:0] rel_t;

  function automatic logic reaches(block_t writer, block_t target);
    block_t lead;
    lead = writer - target;
    return !lead[BlockW-1];
  endfunction

  logic                          seq_clk;

  // Candidate reached
  pwr_state_e                    state_q;
  block_t                        candidate_q;
  logic       [DecideStages-1:0] stage_valid_q;
  logic                          deciding;
  logic                          decide;
  logic                          postpone;
  logic                          capture;

  assign deciding = |stage_valid_q;
  assign decide = (state_q == PwrOn) && cfg_i.duty_enable && !deciding && reaches(
      write_block_i, candidate_q
  );
  assign postpone = decide && (acq_busy_i || rs_armed_i);
  assign capture = decide && !postpone;

  // Stage 1: block leads of both latches over Boff
  block_t                   s1_off_block_q;
  block_t                   s1_sample_lead_q;
  block_t                   s1_after_lead_q;
  logic   [ BlockShift-1:0] s1_sample_low_q;
  logic   [ BlockShift-1:0] s1_after_low_q;
  logic   [      SpanW-1:0] s1_span_q;
  logic   [ OffBlocksW-1:0] s1_off_q;
  logic   [WakeBlocksW-1:0] s1_wake_q;
  logic   [     GuardW-1:0] s1_guard_q;
  logic                     s1_meas_q;

  always_ff @(posedge seq_clk) begin
    if (capture) begin
      s1_off_block_q   <= candidate_q;
      s1_sample_lead_q <= latch_sample_i[LatchBlockLsb+:BlockW] - candidate_q;
      s1_after_lead_q  <= latch_after_i[LatchBlockLsb+:BlockW] - candidate_q;
      s1_sample_low_q  <= latch_sample_i[BlockShift-1:0];
      s1_after_low_q   <= latch_after_i[BlockShift-1:0];
      s1_span_q        <= SpanW'(cfg_i.off_blocks) + SpanW'(cfg_i.wake_blocks);
      s1_off_q         <= cfg_i.off_blocks;
      s1_wake_q        <= cfg_i.wake_blocks;
      s1_guard_q       <= cfg_i.guard;
      s1_meas_q        <= meas_enable_i;
    end
  end

  // Stage 2: both latches against either end of the guarded window
  diff_t                    sample_offset;
  diff_t                    after_offset;
  diff_t                    guard;
  block_t                   s2_off_block_q;
  diff_t                    s2_sample_plus_q;
  diff_t                    s2_sample_minus_q;
  diff_t                    s2_after_plus_q;
  diff_t                    s2_after_minus_q;
  logic   [      SpanW-1:0] s2_span_q;
  logic   [ OffBlocksW-1:0] s2_off_q;
  logic   [WakeBlocksW-1:0] s2_wake_q;
  logic                     s2_meas_q;

  // Latch offsets from Boff x 1,024 wrap at 2^42 like the 32-bit block numbers
  assign sample_offset = diff_t'($signed({s1_sample_lead_q, s1_sample_low_q}));
  assign after_offset  = diff_t'($signed({s1_after_lead_q, s1_after_low_q}));
  assign guard         = diff_t'(s1_guard_q);

  always_ff @(posedge seq_clk) begin
    if (stage_valid_q[0]) begin
      s2_off_block_q    <= s1_off_block_q;
      s2_sample_plus_q  <= sample_offset + guard;
      s2_sample_minus_q <= sample_offset - guard;
      s2_after_plus_q   <= after_offset + guard;
      s2_after_minus_q  <= after_offset - guard;
      s2_span_q         <= s1_span_q;
      s2_off_q          <= s1_off_q;
      s2_wake_q         <= s1_wake_q;
      s2_meas_q         <= s1_meas_q;
    end
  end

  // Stage 3: pick the latch, test the window and work out the cut
  logic                    use_sample;
  diff_t                   latch_plus;
  diff_t                   latch_minus;
  diff_t                   window_end;
  logic                    in_window;
  rel_t                    cut_wake;
  rel_t                    cut_off;
  block_t                  retry;
  block_t                  s3_off_block_q;
  logic                    s3_in_window_q;
  block_t                  s3_cut_wake_q;
  rel_t                    s3_cut_off_q;
  block_t                  s3_retry_q;
  logic   [     SpanW-1:0] s3_span_q;
  logic   [OffBlocksW-1:0] s3_off_q;

  assign use_sample  = !s2_sample_plus_q[DiffW-1];
  assign latch_plus  = use_sample ? s2_sample_plus_q : s2_after_plus_q;
  assign latch_minus = use_sample ? s2_sample_minus_q : s2_after_minus_q;
  assign window_end  = diff_t'({s2_span_q, BlockShift'(0)});
  assign in_window   = s2_meas_q && !latch_plus[DiffW-1] && (latch_minus < window_end);
  assign cut_wake    = rel_t'(latch_minus >>> BlockShift);
  assign cut_off     = cut_wake - rel_t'(s2_wake_q);
  assign retry       = block_t'(latch_plus >>> BlockShift) + 1'b1;

  always_ff @(posedge seq_clk) begin
    if (stage_valid_q[1]) begin
      s3_off_block_q <= s2_off_block_q;
      s3_in_window_q <= in_window;
      s3_cut_wake_q  <= block_t'(cut_wake);
      s3_cut_off_q   <= cut_off;
      s3_retry_q     <= retry;
      s3_span_q      <= s2_span_q;
      s3_off_q       <= s2_off_q;
    end
  end

  // Outcome
  logic   take;
  block_t decided_wake;
  block_t decided_on;
  block_t decided_retry;

  assign take = !s3_in_window_q || (!s3_cut_off_q[RelW-1] && (s3_cut_off_q != '0));
  assign decided_wake = s3_off_block_q + (s3_in_window_q ? s3_cut_wake_q : block_t'(s3_span_q));
  assign decided_on = s3_off_block_q
      + (s3_in_window_q ? block_t'(s3_cut_off_q) : block_t'(s3_off_q));
  assign decided_retry = s3_off_block_q + s3_retry_q;

  // Sequencer state
  pwr_state_e               state_d;
  block_t                   candidate_d;
  block_t                   off_block_q;
  block_t                   wake_block_q;
  block_t                   on_block_q;
  block_t                   hold_end_q;
  logic                     hold_load_q;
  logic                     set_seen_q;
  logic                     waking_q;
  logic                     waking_d;
  logic       [SettleW-1:0] wake_count_q;
  logic       [SettleW-1:0] wake_count_d;
  logic                     on_reached;
  logic                     outcome_take;

  assign on_reached   = reaches(write_block_i, on_block_q);
  assign outcome_take = stage_valid_q[DecideStages-1] && take;

  always_comb begin
    state_d      = state_q;
    candidate_d  = candidate_q;
    waking_d     = 1'b0;
    wake_count_d = '0;

    if (duty_set_i) begin
      candidate_d = write_block_i + block_t'(cfg_i.on_blocks);
    end

    unique case (state_q)
      PwrOn: begin
        if (postpone) begin
          candidate_d = candidate_q + 1'b1;
        end
        if (outcome_take) begin
          state_d = PwrSleep;
        end else if (stage_valid_q[DecideStages-1] && !set_seen_q && !duty_set_i) begin
          candidate_d = decided_retry;
        end
      end
      PwrSleep: begin
        // The last records may still be on their way through the loop engine, data extraction,
        // measurement and DMA writer, which write tracking memories, so those must drain first
        if (sched_asleep_i && units_idle_i) begin
          state_d = PwrOff;
        end
      end
      PwrOff: begin
        if (waking_q) begin
          if (wake_count_q == '0) begin
            state_d = PwrWake;
          end else begin
            waking_d     = 1'b1;
            wake_count_d = wake_count_q - 1'b1;
          end
        end else if (on_reached) begin
          waking_d     = 1'b1;
          wake_count_d = SettleW'(MemWakeCycles - 1);
        end
      end
      PwrWake: begin
        if (sched_prop_done_i) begin
          state_d     = PwrOn;
          candidate_d = wake_block_q + block_t'(cfg_i.on_blocks);
        end
      end
      default: state_d = PwrOn;
    endcase
  end

  always_ff @(posedge seq_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PwrOn;
      candidate_q   <= '0;
      stage_valid_q <= '0;
      set_seen_q    <= 1'b0;
      waking_q      <= 1'b0;
      wake_count_q  <= '0;
      off_block_q   <= '0;
      wake_block_q  <= '0;
      on_block_q    <= '0;
      hold_end_q    <= '0;
      hold_load_q   <= 1'b0;
    end else begin
      state_q       <= state_d;
      candidate_q   <= candidate_d;
      stage_valid_q <= {stage_valid_q[DecideStages-2:0], capture};
      waking_q      <= waking_d;
      wake_count_q  <= wake_count_d;
      hold_load_q   <= outcome_take;
      if (hold_load_q) begin
        hold_end_q <= on_block_q + 1'b1;
      end
      if (capture) begin
        set_seen_q <= 1'b0;
      end else if (duty_set_i) begin
        set_seen_q <= 1'b1;
      end
      if (outcome_take) begin
        off_block_q  <= s3_off_block_q;
        wake_block_q <= decided_wake;
        on_block_q   <= decided_on;
      end
    end
  end

  // Ring wake, held for the rest of OFF. A start before Boff taken in OFF reads its blocks out
  // of the ring, which still holds what was written in ON because the writer is held.
  logic ring_woken_q;
  logic ring_woken_d;

  assign ring_woken_d = (state_q == PwrOff) && (state_d == PwrOff)
      && (ring_woken_q || sched_ring_wake_i);

  // Host wake, held for the rest of the off interval. A request seen in the capture cycle or while
  // the decision is in the pipeline counts once the decision takes an interval, as it would have
  // in SLEEP.
  logic host_woken_q;
  logic host_woken_d;
  logic wake_seen_q;
  logic wake_pending;

  assign host_woken_d = (state_d != PwrOn) &&
      (host_woken_q || mem_wake_req_i || (outcome_take && wake_seen_q) || ring_woken_d);

  // Until the outcome such a request stops the acquisition group from falling asleep, because a
  // taken interval would wake it again at once. It does not wake a sleeping group, because the
  // decision may take no interval.
  assign wake_pending = (capture && mem_wake_req_i) ||
      ((stage_valid_q[0] || stage_valid_q[1]) && (wake_seen_q || mem_wake_req_i));

  always_ff @(posedge seq_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_seen_q <= 1'b0;
    end else if (capture) begin
      wake_seen_q <= mem_wake_req_i;
    end else if (deciding && mem_wake_req_i) begin
      wake_seen_q <= 1'b1;
    end
  end

  // Acquisition idle count
  logic [IdleW-1:0] acq_idle_q;
  logic             acq_idle;

  assign acq_idle = !acq_busy_i && !acq_access_i && (acq_idle_q == '0);

  always_ff @(posedge seq_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_idle_q <= IdleW'(AcqIdleCycles - 1);
    end else if (acq_busy_i || acq_access_i) begin
      acq_idle_q <= IdleW'(AcqIdleCycles - 1);
    end else if (acq_idle_q != '0) begin
      acq_idle_q <= acq_idle_q - 1'b1;
    end
  end

  // Sleep groups
  mem_sleep_t sleep_d;
  mem_sleep_t sleep_q;

  assign sleep_d.ring  = (state_d == PwrOff) && !waking_d && !on_reached && !ring_woken_d;
  assign sleep_d.track = sleep_d.ring && sched_asleep_i && !host_woken_d;
  assign sleep_d.acq   = acq_idle && !host_woken_d && (sleep_q.acq || !wake_pending);

  always_ff @(posedge seq_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q      <= '0;
      host_woken_q <= 1'b0;
      ring_woken_q <= 1'b0;
    end else begin
      sleep_q      <= sleep_d;
      host_woken_q <= host_woken_d;
      ring_woken_q <= ring_woken_d;
    end
  end

  // The acquisition group counts for the host only outside ON, where no host access needs it.
  // The host waits on the same settled-awake levels that the other units use.
  assign mem_awake_o = mem_settled_o.track && ((state_q == PwrOn) || mem_settled_o.acq);

  // Ring write hold from OFF entry until the writer reaches Bon + 1
  logic hold_q;
  logic hold_over;

  // Compared against the live writer block so that the first word of Bon + 1 is written.
  assign hold_over = reaches(write_block_i, hold_end_q);

  always_ff @(posedge seq_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if ((state_q == PwrSleep) && (state_d == PwrOff)) begin
      hold_q <= 1'b1;
    end else if (hold_over) begin
      hold_q <= 1'b0;
    end
  end

  assign ring_write_hold_o = hold_q && !hold_over;

  // Registered outputs
  // A channel can still sleep in ON while it waits to be propagated to W, so ON is reported to
  // the rate switch only once the scheduler has none left.
  logic fe_enable_d;
  logic fe_enable_q;
  logic on_d;
  logic sleep_sched_q;
  logic propagate_q;
  logic wake_irq_q;
  logic on_q;

  assign fe_enable_d = fe_enable_cfg_i && ((state_d == PwrOn) || (state_d == PwrWake)
      || (((state_q == PwrSleep) || (state_q == PwrOff)) && on_reached));
  assign on_d = (state_d == PwrOn) && !capture && !stage_valid_q[0] && !stage_valid_q[1]
      && sched_prop_done_i;

  always_ff @(posedge seq_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_enable_q   <= 1'b0;
      sleep_sched_q <= 1'b0;
      propagate_q   <= 1'b0;
      wake_irq_q    <= 1'b0;
      on_q          <= 1'b1;
    end else begin
      fe_enable_q   <= fe_enable_d;
      sleep_sched_q <= state_d != PwrOn;
      propagate_q   <= state_d == PwrWake;
      wake_irq_q    <= (state_q == PwrWake) && (state_d == PwrOn);
      on_q          <= on_d;
    end
  end

  assign state_o = state_q;
  assign off_block_o = off_block_q;
  assign wake_block_o = wake_block_q;
  assign fe_enable_o = fe_enable_q;
  assign sched_o = '{
          sleep: sleep_sched_q,
          propagate: propagate_q,
          off_block: off_block_q,
          wake_block: wake_block_q
      };
  assign mem_sleep_o = sleep_q;
  assign wake_irq_o = wake_irq_q;
  assign on_o = on_q;

  // Settled-awake levels
  // One count per group of the cycles since its sleep fell, saturating past the wake time. Units
  // that access a group's memories wait for its level, and the RAM wrappers check the same rule
  // with their own counters.
  logic [AwakeW-1:0] track_awake_q;
  logic [AwakeW-1:0] acq_awake_q;
  logic [AwakeW-1:0] ring_awake_q;

  always_ff @(posedge seq_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      track_awake_q <= AwakeW'(MemWakeCycles + 1);
      acq_awake_q   <= AwakeW'(MemWakeCycles + 1);
      ring_awake_q  <= AwakeW'(MemWakeCycles + 1);
    end else begin
      track_awake_q <= sleep_q.track ? '0 :
          track_awake_q + AwakeW'(track_awake_q <= AwakeW'(MemWakeCycles));
      acq_awake_q <= sleep_q.acq ? '0 :
          acq_awake_q + AwakeW'(acq_awake_q <= AwakeW'(MemWakeCycles));
      ring_awake_q <= sleep_q.ring ? '0 :
          ring_awake_q + AwakeW'(ring_awake_q <= AwakeW'(MemWakeCycles));
    end
  end

  assign mem_settled_o.ring  = !sleep_q.ring && (ring_awake_q >= AwakeW'(MemWakeCycles));
  assign mem_settled_o.track = !sleep_q.track && (track_awake_q >= AwakeW'(MemWakeCycles));
  assign mem_settled_o.acq   = !sleep_q.acq && (acq_awake_q >= AwakeW'(MemWakeCycles));

  // Sequencer clock
  // Every term below is a cycle in which some flop of the sequencer takes a new value. A waiting
  // state watches only the input that ends it, so the gate stays shut through a long ON or OFF
  // except at the candidate and on blocks.
  logic acq_idle_moves;
  logic awake_moves;
  logic seq_req;
  logic seq_en;

  assign acq_idle_moves = (acq_busy_i || acq_access_i) ? (acq_idle_q != IdleW'(AcqIdleCycles - 1)) :
      (acq_idle_q != '0);
  assign awake_moves = (sleep_q.track ? (track_awake_q != '0) :
      (track_awake_q <= AwakeW'(MemWakeCycles))) || (sleep_q.acq ? (acq_awake_q != '0) :
      (acq_awake_q <= AwakeW'(MemWakeCycles))) || (sleep_q.ring ? (ring_awake_q != '0) :
      (ring_awake_q <= AwakeW'(MemWakeCycles)));

  assign seq_req = duty_set_i || decide || deciding || hold_load_q || mem_wake_req_i ||
      sched_ring_wake_i || wake_irq_q || acq_idle_moves || awake_moves || (sleep_d != sleep_q) ||
      (fe_enable_d != fe_enable_q) || (on_d != on_q) ||
      (hold_q && hold_over) ||
      ((state_q == PwrSleep) && sched_asleep_i && units_idle_i) ||
      ((state_q == PwrOff) && (waking_q || on_reached)) ||
      ((state_q == PwrWake) && sched_prop_done_i);
  assign seq_en = seq_req || cfg_i.force_clocks || !rst_ni;

  msl_clock_gate u_seq_clock_gate (
      .clk_i      (clk_i),
      .en_i       (seq_en),
      .test_mode_i(test_mode_i),
      .clk_o      (seq_clk)
  );

  // Latch bits above the 32-bit block number are not compared
  logic unused_inputs;

  assign unused_inputs = ^{
      latch_sample_i[SampleIndexW-1:LatchBlockLsb+BlockW],
      latch_after_i[SampleIndexW-1:LatchBlockLsb+BlockW]
  };

  `MSL_ASSERT(DecisionOnlyInOn, deciding |-> state_q == PwrOn, clk_i, rst_ni)
  `MSL_ASSERT(WakingOnlyInOff, waking_q |-> state_q == PwrOff, clk_i, rst_ni)
  `MSL_ASSERT(RingSleepOnlyInOff, sleep_q.ring |-> state_q == PwrOff, clk_i, rst_ni)
  `MSL_ASSERT(TrackSleepWithRing, sleep_q.track |-> sleep_q.ring, clk_i, rst_ni)
  `MSL_ASSERT(WakeAfterRingAwake, state_q == PwrWake |-> !sleep_q.ring && !sleep_q.track, clk_i,
              rst_ni)
  // A shut gate loses no update
`ifndef SYNTHESIS
  logic seq_held;

  assign seq_held = (state_d == state_q) && (candidate_d == candidate_q) && !capture
      && !outcome_take && (waking_d == waking_q) && (wake_count_d == wake_count_q)
      && (host_woken_d == host_woken_q) && (ring_woken_d == ring_woken_q) && (sleep_d == sleep_q)
      && (fe_enable_d == fe_enable_q)
      && !duty_set_i && !(deciding && mem_wake_req_i);
`endif

  `MSL_ASSERT(SeqQuietWhenGated, !seq_en |-> seq_held, clk_i, rst_ni)
  `MSL_ASSERT(OnOnlyInOn, on_q |-> state_q == PwrOn && !deciding, clk_i, rst_ni)

endmodule
