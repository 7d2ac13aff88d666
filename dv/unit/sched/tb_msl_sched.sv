// Unit testbench for msl_sched with lane and loop-engine models
`timescale 1ns / 1ps

module tb_msl_sched;
  import msl_pkg::*;

  import "DPI-C" function void tb_rng_seed(input int unsigned seed);
  import "DPI-C" function int unsigned tb_rng_below(input int unsigned bound);
  import "DPI-C" function int unsigned tb_rng_word();

  localparam int ReadyLimit = 62;
  localparam int OverrunAge = 63;
  localparam int LaneWords = 64;
  localparam int LaneExtra = 6;
  localparam int SwapBudget = 8;
  localparam int StateSettle = 200;
  localparam int StarveLimit = 8000;
  localparam int OverrunGrace = 120;
  localparam int BreakWindow = 4;
  localparam int QuietCycles = 3000;
  localparam chip_t CodeLength = 10'd1023;
  localparam int RaceLeads = 10;
  localparam int AckHold = 40;

  typedef enum int {
    TbIdle,
    TbActive,
    TbStopping,
    TbSleeping
  } tb_state_e;

  typedef struct {
    chan_t chan;
    gen_t gen;
    logic [EpochCountW-1:0] epoch;
    int due;
  } pending_ack_t;

  // DUT connections
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  block_t                            write_block;
  logic                              stream_break;
  logic                              brk;
  logic                              cmd_valid;
  logic                              cmd_ready;
  sched_cmd_t                        cmd;
  logic                              stop_valid;
  chan_t                             stop_chan;
  track_cfg_t      [NumChannels-1:0] track_cfg;
  chan_code_cfg_t  [NumChannels-1:0] code_cfg;
  chan_t                             rate_rd_chan;
  rates_t                            rate_rd_data;
  logic                              job_valid;
  logic                              job_ready;
  lane_job_t                         job;
  logic                              wb_valid;
  lane_writeback_t                   wb;
  logic                              rec_valid;
  epoch_rec_t                        rec;
  logic                              spacing_refused;
  chan_t                             spacing_refused_chan;
  logic                              ack_valid;
  epoch_ack_t                        ack;
  chan_status_t    [NumChannels-1:0] status;
  logic            [NumChannels-1:0] active;
  logic            [NumChannels-1:0] stopped;
  logic                              refused;
  pwr_sched_t                        pwr;
  logic                              asleep;
  logic                              prop_done;
  logic                              ring_wake;
  logic                              mem_sleep;
  rs_sched_t                         rs;
  logic                              rs_done;
  logic                              rescale_valid;
  logic                              rescale_ready;
  rescale_req_t                      rescale;
  track_pend_t     [NumChannels-1:0] track_pend;
  logic                              set_rd_valid;
  chan_t                             set_rd_chan;
  chan_settings_t                    set_rd_data;

  always #1 clk = ~clk;

  // Host window RAM: the scheduler's read is served at the next edge and answered one cycle
  // later, from the settings as they are at that edge
  always @(posedge clk) begin
    if (set_rd_valid) begin
      set_rd_data <= '{cfg: track_cfg[set_rd_chan], pend: track_pend[set_rd_chan],
                       code_cfg: code_cfg[set_rd_chan]};
    end
  end

  // Settled-awake level of the contexts, as the power controller derives it
  int   awake_count = MemWakeCycles;
  logic awake;

  always @(posedge clk) begin
    awake_count <= mem_sleep ? 0 : ((awake_count > MemWakeCycles) ? awake_count : awake_count + 1);
  end

  assign awake = !mem_sleep && (awake_count >= MemWakeCycles);

  // The scheduler runs on its own gate, open on its request and during reset
  logic clk_req;
  logic sched_clk;

  msl_clock_gate u_gate (
      .clk_i      (clk),
      .en_i       (clk_req || !rst_n),
      .test_mode_i(1'b0),
      .clk_o      (sched_clk)
  );

  int unsigned gated_cycles = 0;
  int unsigned total_cycles = 0;

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (!clk_req && rst_n) gated_cycles <= gated_cycles + 1;
  end

  msl_sched u_dut (
      .clk_i                 (sched_clk),
      .rst_ni                (rst_n),
      .write_block_i         (write_block),
      .stream_start_block_i  (write_block - block_t'(RingBlocks - 1)),
      .stream_break_i        (stream_break),
      .break_i               (brk),
      .code_length_i         (CodeLength),
      .cmd_valid_i           (cmd_valid),
      .cmd_ready_o           (cmd_ready),
      .cmd_i                 (cmd),
      .stop_valid_i          (stop_valid),
      .stop_chan_i           (stop_chan),
      .set_rd_valid_o        (set_rd_valid),
      .set_rd_chan_o         (set_rd_chan),
      .set_rd_data_i         (set_rd_data),
      .rate_rd_chan_o        (rate_rd_chan),
      .rate_rd_data_i        (rate_rd_data),
      .job_valid_o           (job_valid),
      .job_ready_i           (job_ready),
      .job_o                 (job),
      .wb_valid_i            (wb_valid),
      .wb_i                  (wb),
      .rec_valid_i           (rec_valid),
      .rec_i                 (rec),
      .spacing_refused_i     (spacing_refused),
      .spacing_refused_chan_i(spacing_refused_chan),
      .ack_valid_i           (ack_valid),
      .ack_i                 (ack),
      .status_o              (status),
      .active_o              (active),
      .stopped_o             (stopped),
      .refused_o             (refused),
      .pwr_i                 (pwr),
      .asleep_o              (asleep),
      .prop_done_o           (prop_done),
      .ring_wake_o           (ring_wake),
      .mem_sleep_i           (mem_sleep),
      .awake_i               (awake),
      .clk_req_o             (clk_req),
      .rs_i                  (rs),
      .rs_done_o             (rs_done),
      .rescale_valid_o       (rescale_valid),
      .rescale_ready_i       (rescale_ready),
      .rescale_o             (rescale)
  );

  // Rate table, one version per acknowledgement
  int unsigned rate_version[NumChannels];

  function automatic rates_t rate_value(int chan, int unsigned version);
    rates_t rates;
    rates.code_inc = 32'h1000_0000 ^ (32'(chan) << 20) ^ version;
    rates.carr_inc = (version * 32'h9E37_79B9) ^ 32'(chan);
    return rates;
  endfunction

  always_comb rate_rd_data = rate_value(int'(rate_rd_chan), rate_version[rate_rd_chan]);

  // Reference state of every channel
  tb_state_e                        m_state             [NumChannels];
  gen_t                             m_gen               [NumChannels];
  block_t                           m_next              [NumChannels];
  bit                               m_has_epoch         [NumChannels];
  bit                               m_outstanding       [NumChannels];
  bit                               m_in_flight         [NumChannels];
  bit                               m_pending           [NumChannels];
  bit                               m_first             [NumChannels];
  bit                               m_refused           [NumChannels];
  bit                               m_break_expect      [NumChannels];
  stop_cause_e                      m_cause             [NumChannels];
  context_t                         m_ctx               [NumChannels];
  sched_cmd_t                       m_init              [NumChannels];
  int                               m_elig_since        [NumChannels];
  int                               m_last_active       [NumChannels];
  int                               m_state_since       [NumChannels];
  int                               m_late_since        [NumChannels];
  logic           [EpochCountW-1:0] m_epoch             [NumChannels];
  int unsigned                      ack_delay_max       [NumChannels];
  bit                               m_woken             [NumChannels];
  context_t                         m_prop_ctx          [NumChannels];
  logic                             m_prop_epoch        [NumChannels];
  prop_mode_e                       m_prop_mode         [NumChannels];
  bit                               m_prop_busy         [NumChannels];
  bit                               m_switched          [NumChannels];
  bit                               m_rescaled          [NumChannels];
  bit                               m_told              [NumChannels];
  int                               m_told_at           [NumChannels];
  track_pend_t                      pend_snap           [NumChannels];

  // Slot snapshots taken when the lane accepts a job
  track_cfg_t                       cfg_snap            [NumChannels];
  chan_code_cfg_t                   code_snap           [NumChannels];
  int unsigned                      version_snap        [NumChannels];

  // Lane model
  bit                               lane_busy;
  lane_job_t                        lane_job;
  bit                               lane_boundary;
  int                               lane_end;
  int                               lane_rec_at;
  int                               lane_ready_at;
  int                               lane_gap_max;
  bit                               job_checked;
  bit                               job_boundary;
  int                               job_elig_since;
  int                               last_job_chan;

  // Loop-engine model
  pending_ack_t                     ack_queue           [          $];
  int                               last_due;

  // Host requests applied in the next cycle
  sched_cmd_t                       cmd_queue           [          $];
  int                               stop_request;
  int                               cfg_request;
  bit                               break_request;
  bit                               clear_break_request;
  int                               last_cmd_cycle;

  // Stale events of an old generation, injected on free cycles
  bit                               stale_wb_request;
  bit                               stale_rec_request;
  bit                               stale_ack_request;
  chan_t                            stale_chan;
  gen_t                             stale_gen;

  // Run settings
  int unsigned                      seed;
  int                               cyc;
  int                               w_period;
  int                               w_count;
  int                               epoch_pct;
  bit                               overrun_allowed;
  bit                               measure_gap;
  int                               break_deadline;
  int                               t_accept;
  int                               lane_ready_cycle;

  // Results
  int                               passed;
  int                               failed;
  int                               jobs;
  int                               back_to_back;
  int                               overrun_stops;
  int                               break_stops;
  int                               refusals_expected;
  int                               refusals_seen;
  int                               max_gap;
  int                               restart_jobs;
  int                               record_races;
  int                               sleeps;
  int                               wakes;
  int                               wake_skips;
  int                               late_sleeps;
  int                               late_wakes;
  int                               ring_wakes_expected;
  int                               ring_wakes_seen;
  int                               rescales;
  int                               dead_advances;
  int                               held_rescales;
  bit                               m_held              [NumChannels];
  int                               pending_taken;
  int                               pending_kept;
  int                               sleep_stops;

  // Power and rate-switch stimulus
  int                               sleep_since;
  int                               go_since;
  int                               mem_wake_at;
  int                               rescale_ready_pct;
  int                               prop_answers;
  int                               prop_requests;
  int                               prop_since;
  bit                               stop_on_wake;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL cycle %0d: %s", cyc, message);
    end
  endfunction

  function automatic int age_of(block_t block);
    return int'(signed'(write_block - block));
  endfunction

  // Next block from Boff to W - 1 while the sequencer is back in ON
  function automatic bit late_held(int chan);
    return !pwr.sleep && signed'(m_next[chan] - pwr.off_block) >= 0
        && signed'(m_next[chan] - pwr.wake_block) < 0;
  endfunction

  // Age of the first block the channel reads, W for one held inside the last off interval
  function automatic int read_age(int chan);
    return late_held(chan) ? age_of(pwr.wake_block) : age_of(m_next[chan]);
  endfunction

  function automatic bit boundary_of(sched_cmd_t command);
    longint phase_end;
    phase_end = longint'(command.code_phase) + (longint'(command.code_inc) << 10);
    return phase_end >= (longint'(CodeLength) << 32);
  endfunction

  function automatic void set_state(int chan, tb_state_e state);
    if (m_state[chan] != state) m_state_since[chan] = cyc;
    m_state[chan] = state;
  endfunction

  // Start command with a random context
  function automatic sched_cmd_t make_start(int chan, int age, bit boundary, bit refuse);
    sched_cmd_t command;
    command                 = '0;
    command.chan            = chan_t'(chan);
    command.refuse          = refuse;
    command.start_block     = write_block - block_t'(age);
    command.code_phase.chip = chip_t'(tb_rng_below(32'(CodeLength)));
    command.code_phase.frac = tb_rng_word();
    command.code_inc        = 32'h0800_0000 + tb_rng_below(32'h0100_0000);
    if (boundary) command.code_phase.chip = CodeLength - chip_t'(1);
    else if (command.code_phase.chip > 10'd900) command.code_phase.chip = 10'd5;
    command.carr_phase = tb_rng_word();
    command.carr_inc   = tb_rng_word();
    command.cfg        = track_cfg_t'(tb_rng_word());
    return command;
  endfunction

  // Pending setting a few epochs around the channel's next boundary
  function automatic track_pend_t make_pend(int chan);
    track_pend_t pend;
    context_t    model_ctx;
    model_ctx    = m_first[chan] ? context_init(m_init[chan]) : m_ctx[chan];
    pend.pending = tb_rng_below(4) != 0;
    pend.epoch   = model_ctx.epoch_count + EpochCountW'(tb_rng_below(5)) - EpochCountW'(1);
    pend.cfg     = track_cfg_t'(tb_rng_word());
    return pend;
  endfunction

  // Observe the DUT outputs of this cycle
  function automatic void observe();
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (stopped[chan]) begin
        if (m_break_expect[chan]) begin
          m_break_expect[chan] = 1'b0;
          break_stops++;
          check(1'b1, "break stop");
        end else begin
          check(m_state[chan] == TbActive && read_age(chan) >= OverrunAge, $sformatf(
                "unexpected stop strobe on channel %0d", chan));
          check(overrun_allowed, $sformatf("overrun of channel %0d under a feasible load", chan));
          set_state(chan, TbStopping);
          m_cause[chan]      = StopOverrun;
          m_late_since[chan] = -1;
          overrun_stops++;
        end
      end
    end
    if (cyc == break_deadline) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        check(!m_break_expect[chan], $sformatf("no break strobe on channel %0d", chan));
        m_break_expect[chan] = 1'b0;
      end
    end
    if (refused) refusals_seen++;
    if (ring_wake) ring_wakes_seen++;
    if (asleep) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        check(!m_in_flight[chan] && m_state[chan] != TbActive, $sformatf(
              "asleep while channel %0d is in state %0d", chan, m_state[chan]));
      end
    end

    // Periodic status comparison once the reference has been steady
    if (cyc % 64 == 0) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (cyc - m_state_since[chan] >= StateSettle && cyc - last_cmd_cycle > 8) begin
          chan_state_e expected;
          case (m_state[chan])
            TbIdle:     expected = ChIdle;
            TbActive:   expected = ChActive;
            TbSleeping: expected = ChSleeping;
            default:    expected = ChStopping;
          endcase
          check(
              status[chan].state == expected && status[chan].gen == m_gen[chan]
                && status[chan].cause == m_cause[chan]
                && status[chan].refused == m_refused[chan]
                && active[chan] == (expected != ChIdle),
              $sformatf(
              "status of channel %0d: state %0d gen %0d cause %0d refused %0d, expected %0d %0d %0d %0d",
              chan,
              status[chan].state,
              status[chan].gen,
              status[chan].cause,
              status[chan].refused,
              expected,
              m_gen[chan],
              m_cause[chan],
              m_refused[chan]
              ));
        end
      end
    end
  endfunction

  // Setting a block gets: the pending one from its boundary epoch on, else the one in force
  function automatic track_cfg_t expected_cfg(track_cfg_t in_force, track_pend_t pend,
                                              context_t ctx, bit boundary);
    logic [EpochCountW-1:0] boundary_epoch;
    logic [EpochCountW-1:0] lead;
    boundary_epoch = ctx.epoch_count + EpochCountW'(!ctx.prompt_behind);
    lead           = boundary_epoch - pend.epoch;
    if (boundary && pend.pending && !lead[EpochCountW-1]) return pend.cfg;
    return in_force;
  endfunction

  // A job shown for the first time
  function automatic void check_job();
    int chan;
    int age;
    bit rates_ok;
    chan = int'(job.chan);
    age  = age_of(job.block);
    jobs++;
    check(job.gen == m_gen[chan], $sformatf("job gen %0d for channel %0d", job.gen, chan));
    check(job.block == m_next[chan], $sformatf(
          "job block %0h for channel %0d, expected %0h", job.block, chan, m_next[chan]));
    check(m_last_active[chan] >= t_accept, $sformatf("job for inactive channel %0d", chan));
    check(age >= 1 && age <= OverrunAge, $sformatf("job block of channel %0d has age %0d", chan, age
          ));
    check(!(m_has_epoch[chan] && m_outstanding[chan]), $sformatf(
          "channel %0d picked with its record outstanding", chan));
    if (m_first[chan]) begin
      check(
          job.ctx.code_phase == m_init[chan].code_phase
            && job.ctx.code_inc == m_init[chan].code_inc
            && job.ctx.carr_phase == m_init[chan].carr_phase
            && job.ctx.carr_inc == m_init[chan].carr_inc && job.ctx.cfg == m_init[chan].cfg,
          $sformatf("first context of channel %0d", chan));
    end else begin
      check(job.ctx == m_ctx[chan], $sformatf("context of channel %0d", chan));
    end
    begin
      context_t   model_ctx;
      track_cfg_t now_cfg;
      track_cfg_t snap_cfg;
      model_ctx = m_first[chan] ? context_init(m_init[chan]) : m_ctx[chan];
      now_cfg   = expected_cfg(track_cfg[chan], track_pend[chan], model_ctx, m_has_epoch[chan]);
      snap_cfg  = expected_cfg(cfg_snap[chan], pend_snap[chan], model_ctx, m_has_epoch[chan]);
      check(job.cfg_host == now_cfg || job.cfg_host == snap_cfg, $sformatf(
            "host config of channel %0d", chan));
      if (m_has_epoch[chan] && track_pend[chan].pending && track_pend[chan] == pend_snap[chan])
      begin
        if (now_cfg == track_pend[chan].cfg && now_cfg != track_cfg[chan]) pending_taken++;
        else if (now_cfg != track_pend[chan].cfg) pending_kept++;
      end
    end
    if (pwr.sleep && cyc - sleep_since > 3) begin
      check(signed'(job.block - pwr.off_block) < 0, $sformatf(
            "job for block %0h of channel %0d at or after the off block %0h",
            job.block,
            chan,
            pwr.off_block
            ));
    end
    if (!pwr.sleep) begin
      check(signed'(job.block - pwr.off_block) < 0 || signed'(job.block - pwr.wake_block) >= 0,
            $sformatf(
            "job for block %0h of channel %0d inside the last off interval", job.block, chan));
    end
    if (rs.go && cyc - go_since > 3 && !m_switched[chan]) begin
      check(signed'(job.block - rs.block) < 0, $sformatf(
            "job for block %0h of channel %0d not yet rescaled", job.block, chan));
    end
    if (m_told[chan]) begin
      check(cyc - m_told_at[chan] >= 3, $sformatf(
            "job of channel %0d %0d cycles after its rescale handshake", chan, cyc - m_told_at[chan]
            ));
    end
    check(job.code_cfg == code_cfg[chan] || job.code_cfg == code_snap[chan], $sformatf(
          "code config of channel %0d", chan));
    rates_ok = 1'b0;
    for (int unsigned version = version_snap[chan]; version <= rate_version[chan]; version++) begin
      if (job.rates == rate_value(chan, version)) rates_ok = 1'b1;
    end
    check(rates_ok, $sformatf("rates of channel %0d", chan));

    // Earliest deadline among channels eligible for the whole slot
    for (int other = 0; other < NumChannels; other++) begin
      if (other != chan && m_elig_since[other] >= 0 && m_elig_since[other] <= t_accept) begin
        int lead;
        lead = int'(signed'(m_next[other] - job.block));
        check(!(lead < 0 || (lead == 0 && other < chan)), $sformatf(
              "picked channel %0d block %0h over older channel %0d block %0h",
              chan,
              job.block,
              other,
              m_next[other]
              ));
      end
    end

    if (chan == last_job_chan) back_to_back++;
    last_job_chan = chan;
    if (m_first[chan] && m_gen[chan] != stale_gen && chan_t'(chan) == stale_chan) restart_jobs++;
    job_boundary    = m_has_epoch[chan];
    job_elig_since  = m_elig_since[chan];
    m_first[chan]   = 1'b0;
    m_pending[chan] = 1'b1;
    m_next[chan]    = job.block + block_t'(1);
    if (m_state[chan] == TbIdle) set_state(chan, TbStopping);
  endfunction

  // Propagation and rescale requests and answers, seen at the arithmetic unit's ports
  function automatic void observe_prop();
    if (u_dut.u_store.u_prop.req_valid_i) begin
      check(u_dut.u_store.u_prop.req_ready_o, "propagation request offered while the unit is busy");
    end
    if (u_dut.u_store.u_prop.req_valid_i && u_dut.u_store.u_prop.req_ready_o) begin
      prop_req_t request;
      int        chan;
      context_t  model_ctx;
      request   = u_dut.u_store.u_prop.req_i;
      chan      = int'(request.chan);
      model_ctx = m_first[chan] ? context_init(m_init[chan]) : m_ctx[chan];
      prop_requests++;
      check(!m_prop_busy[chan], $sformatf("second request for channel %0d", chan));
      check(request.gen == m_gen[chan], $sformatf("request generation of channel %0d", chan));
      check(request.ctx == model_ctx, $sformatf("request context of channel %0d", chan));
      if (request.mode == PropWake) begin
        check(m_state[chan] == TbSleeping && (pwr.propagate || !pwr.sleep) && !m_woken[chan],
              $sformatf("wake request for channel %0d in state %0d", chan, m_state[chan]));
        check(request.blocks == PropBlocksW'(pwr.wake_block - m_next[chan]), $sformatf(
              "wake request of channel %0d for %0d blocks", chan, request.blocks));
        check(!request.dead_advance, "wake request with a dead-interval advance");
        m_prop_ctx[chan] =
            tb_prop_ref_pkg::wake(model_ctx, 32'(request.blocks), CodeLength, m_prop_epoch[chan]);
        if (stop_on_wake) begin
          stop_request = chan;
          stop_on_wake = 1'b0;
        end
      end else begin
        check(
            m_state[chan] == TbActive && rs.go && !m_rescaled[chan] && !m_in_flight[chan]
              && !m_pending[chan] && !m_outstanding[chan]
              && signed'(m_next[chan] - rs.block) >= 0,
            $sformatf("rescale request for channel %0d", chan));
        check(request.dead_advance == (m_next[chan] == rs.block), $sformatf(
              "dead advance of channel %0d at block %0h", chan, m_next[chan]));
        if (request.dead_advance) dead_advances++;
        m_prop_ctx[chan] = tb_prop_ref_pkg::rescale(model_ctx, request.dead_advance, rs.scale,
                                                    CodeLength, m_prop_epoch[chan]);
      end
      m_prop_mode[chan] = request.mode;
      m_prop_busy[chan] = 1'b1;
    end
    if (u_dut.u_store.u_prop.rsp_valid_o) begin
      int chan;
      chan = int'(u_dut.u_store.u_prop.rsp_o.chan);
      prop_answers++;
      check(m_prop_busy[chan], $sformatf("answer for channel %0d without a request", chan));
      m_prop_busy[chan] = 1'b0;
      if (u_dut.u_store.u_prop.rsp_o.gen == m_gen[chan]) begin
        if (m_state[chan] == TbSleeping && m_prop_mode[chan] == PropWake) begin
          m_ctx[chan]       = m_prop_ctx[chan];
          m_first[chan]     = 1'b0;
          m_next[chan]      = pwr.wake_block;
          m_has_epoch[chan] = m_prop_epoch[chan];
          m_woken[chan]     = 1'b1;
          wakes++;
          if (!pwr.sleep) late_wakes++;
        end else if (m_state[chan] == TbActive && m_prop_mode[chan] == PropRescale) begin
          m_ctx[chan]       = m_prop_ctx[chan];
          m_first[chan]     = 1'b0;
          m_has_epoch[chan] = m_prop_epoch[chan];
          m_rescaled[chan]  = 1'b1;
          m_switched[chan]  = m_told[chan];
          rescales++;
        end
      end
    end
  endfunction

  // One cycle: observe, then drive the inputs sampled at the next rising edge
  function automatic void cycle();
    cyc++;
    wb_valid        = 1'b0;
    rec_valid       = 1'b0;
    ack_valid       = 1'b0;
    stop_valid      = 1'b0;
    brk             = 1'b0;
    spacing_refused = 1'b0;

    observe();

    // Rescales held back by a record still outstanding
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (rs.go && m_state[chan] == TbActive && !m_rescaled[chan] && m_outstanding[chan]
          && m_next[chan] == rs.block && !m_held[chan]) begin
        m_held[chan] = 1'b1;
        held_rescales++;
      end
    end

    // Sample time
    if (++w_count >= w_period) begin
      w_count     = 0;
      write_block = write_block + block_t'(1);
    end

    // Host commands, taken at the next edge when ready is already high
    cmd_valid = (cmd_queue.size() != 0);
    if (cmd_valid) cmd = cmd_queue[0];
    if (cmd_valid && cmd_ready) begin
      sched_cmd_t command;
      int         chan;
      command        = cmd_queue.pop_front();
      chan           = int'(command.chan);
      last_cmd_cycle = cyc;
      if (command.refuse || m_state[chan] != TbIdle || stream_break || rs.armed) begin
        m_refused[chan] = 1'b1;
        refusals_expected++;
      end else begin
        m_gen[chan] = m_gen[chan] + gen_t'(1);
        if (pwr.sleep && signed'(command.start_block - pwr.off_block) < 0) ring_wakes_expected++;
        set_state(chan, TbActive);
        m_next[chan]        = command.start_block;
        m_has_epoch[chan]   = boundary_of(command);
        m_outstanding[chan] = 1'b0;
        m_first[chan]       = 1'b1;
        m_init[chan]        = command;
        m_ctx[chan]         = context_init(command);
        m_refused[chan]     = 1'b0;
        m_woken[chan]       = 1'b0;
        m_switched[chan]    = 1'b0;
        m_rescaled[chan]    = 1'b0;
        m_held[chan]        = 1'b0;
        m_told[chan]        = 1'b0;
        m_epoch[chan]       = '0;
      end
    end

    if (stop_request >= 0) begin
      stop_valid = 1'b1;
      stop_chan  = chan_t'(stop_request);
      if (m_state[stop_request] == TbActive || m_state[stop_request] == TbSleeping) begin
        if (m_state[stop_request] == TbSleeping) sleep_stops++;
        set_state(stop_request, TbStopping);
        m_cause[stop_request] = StopHost;
      end
      stop_request = -1;
    end

    if (clear_break_request) begin
      stream_break        = 1'b0;
      clear_break_request = 1'b0;
    end
    if (cfg_request >= 0) begin
      track_cfg[cfg_request]  = track_cfg_t'(tb_rng_word());
      code_cfg[cfg_request]   = chan_code_cfg_t'(tb_rng_word());
      track_pend[cfg_request] = make_pend(cfg_request);
      cfg_request             = -1;
    end

    if (break_request) begin
      brk            = 1'b1;
      stream_break   = 1'b1;
      break_request  = 1'b0;
      break_deadline = cyc + BreakWindow;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (m_state[chan] == TbActive || m_state[chan] == TbSleeping) begin
          set_state(chan, TbStopping);
          m_cause[chan]        = StopStreamBreak;
          m_break_expect[chan] = 1'b1;
          m_late_since[chan]   = -1;
        end
      end
    end

    // New job shown by the scheduler
    if (job_valid && !job_checked) begin
      check_job();
      job_checked = 1'b1;
    end

    // Lane: take a job
    job_ready = !lane_busy && (cyc >= lane_ready_at);
    if (job_valid && job_ready) begin
      int chan;
      chan = int'(job.chan);
      // Swap time counts only when the channel was ready before the lane was
      if (measure_gap && job_elig_since >= 0 && job_elig_since <= lane_ready_cycle) begin
        max_gap = (cyc - lane_ready_cycle > max_gap) ? cyc - lane_ready_cycle : max_gap;
      end
      lane_busy         = 1'b1;
      lane_job          = job;
      lane_boundary     = job_boundary;
      lane_end          = cyc + LaneWords + int'(tb_rng_below(LaneExtra + 1));
      lane_rec_at       = lane_boundary ? cyc + 1 + int'(tb_rng_below(LaneWords)) : -1;
      m_in_flight[chan] = 1'b1;
      m_pending[chan]   = 1'b0;
      job_checked       = 1'b0;
      t_accept          = cyc;
      for (int other = 0; other < NumChannels; other++) begin
        cfg_snap[other]     = track_cfg[other];
        code_snap[other]    = code_cfg[other];
        version_snap[other] = rate_version[other];
        pend_snap[other]    = track_pend[other];
      end
    end

    // Lane: record and write-back
    if (lane_busy && cyc == lane_rec_at) begin
      int chan;
      chan = int'(lane_job.chan);
      rec_valid = 1'b1;
      rec = epoch_rec_t'({
        tb_rng_word(), tb_rng_word(), tb_rng_word(), tb_rng_word(), tb_rng_word()
      });
      rec.chan = lane_job.chan;
      rec.gen = lane_job.gen;
      rec.epoch = m_epoch[chan];
      m_epoch[chan]++;
      if (lane_job.gen == m_gen[chan] && m_state[chan] != TbIdle) m_outstanding[chan] = 1'b1;
      last_due = (cyc + 1 + int'(tb_rng_below(ack_delay_max[chan])) > last_due + 1) ?
          cyc + 1 + int'(tb_rng_below(ack_delay_max[chan])) : last_due + 1;
      ack_queue.push_back('{lane_job.chan, lane_job.gen, rec.epoch, last_due});
    end
    if (lane_busy && cyc == lane_end) begin
      int       chan;
      context_t next_ctx;
      chan                     = int'(lane_job.chan);
      next_ctx                 = lane_job.ctx;
      next_ctx.code_phase.frac = next_ctx.code_phase.frac + tb_rng_word();
      next_ctx.carr_cycles     = tb_rng_word();
      next_ctx.spare           = ContextSpareW'({tb_rng_word(), tb_rng_word(), tb_rng_word()});
      next_ctx.fresh           = 1'b0;
      next_ctx.epoch_count     = next_ctx.epoch_count + EpochCountW'(lane_boundary);
      wb_valid                 = 1'b1;
      wb                       = '0;
      wb.chan                  = lane_job.chan;
      wb.gen                   = lane_job.gen;
      wb.ctx                   = next_ctx;
      wb.next_has_epoch        = (tb_rng_below(100) < 32'(epoch_pct));
      wb.next_epoch            = m_epoch[chan];
      wb.ctx.prompt_behind     = wb.next_has_epoch && tb_rng_below(4) == 0;
      next_ctx                 = wb.ctx;
      m_in_flight[chan]        = 1'b0;
      m_has_epoch[chan]        = wb.next_has_epoch;
      m_ctx[chan]              = next_ctx;
      lane_busy                = 1'b0;
      lane_ready_at            = cyc + 1 + int'(tb_rng_below(lane_gap_max + 1));
      lane_ready_cycle         = lane_ready_at;
      if (tb_rng_below(50) == 0) begin
        spacing_refused      = 1'b1;
        spacing_refused_chan = lane_job.chan;
      end
    end

    // Loop engine: acknowledge in order after a random delay
    if (ack_queue.size() != 0 && ack_queue[0].due <= cyc) begin
      pending_ack_t entry;
      int           chan;
      entry     = ack_queue.pop_front();
      chan      = int'(entry.chan);
      ack_valid = 1'b1;
      ack.chan  = entry.chan;
      ack.gen   = entry.gen;
      ack.epoch = entry.epoch;
      rate_version[chan]++;
      if (entry.gen == m_gen[chan] && m_state[chan] != TbIdle) m_outstanding[chan] = 1'b0;
    end

    // Stale events on free cycles
    if (stale_wb_request && !wb_valid) begin
      wb_valid          = 1'b1;
      wb                = lane_writeback_t'({16{tb_rng_word()}});
      wb.chan           = stale_chan;
      wb.gen            = stale_gen;
      wb.next_has_epoch = 1'b0;
      stale_wb_request  = 1'b0;
    end
    if (stale_rec_request && !rec_valid) begin
      rec_valid         = 1'b1;
      rec               = '0;
      rec.chan          = stale_chan;
      rec.gen           = stale_gen;
      stale_rec_request = 1'b0;
    end
    if (stale_ack_request && !ack_valid) begin
      ack_valid         = 1'b1;
      ack               = '0;
      ack.chan          = stale_chan;
      ack.gen           = stale_gen;
      stale_ack_request = 1'b0;
    end

    observe_prop();

    // Loop engine: rescale requests
    rescale_ready = tb_rng_below(100) < 32'(rescale_ready_pct);
    if (rescale_valid && rescale_ready) begin
      int chan;
      chan = int'(rescale.chan);
      check(rs.go && m_prop_busy[chan] || m_rescaled[chan], $sformatf(
            "rescale request of channel %0d without its context rescale", chan));
      if (rescale.gen == m_gen[chan] && m_state[chan] == TbActive) begin
        m_told[chan]     = 1'b1;
        m_told_at[chan]  = cyc;
        m_switched[chan] = m_rescaled[chan];
      end
    end

    // Sleep, wake and switch outputs
    if (prop_done && pwr.propagate && cyc - prop_since > 2) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        check(!m_prop_busy[chan] && !(m_state[chan] == TbSleeping && !m_woken[chan]), $sformatf(
              "propagation done before channel %0d", chan));
      end
    end
    if (rs_done) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        check(m_state[chan] != TbActive || m_switched[chan], $sformatf(
              "switch done before channel %0d", chan));
      end
    end
    if (mem_sleep) mem_wake_at = cyc + MemWakeCycles;
    if (cmd_ready) begin
      check(!mem_sleep && cyc >= mem_wake_at, "command taken while the contexts sleep");
    end

    // Reference transitions and eligibility
    for (int chan = 0; chan < NumChannels; chan++) begin
      int age;
      bit eligible;
      bit sleep_held;
      bit switch_held;
      bit read_late;
      age         = age_of(m_next[chan]);
      sleep_held  = (pwr.sleep && signed'(m_next[chan] - pwr.off_block) >= 0) || late_held(chan);
      switch_held = rs.go && !m_switched[chan] && signed'(m_next[chan] - rs.block) >= 0;
      read_late   = read_age(chan) >= OverrunAge;
      if (m_state[chan] == TbStopping && !m_in_flight[chan] && !m_pending[chan]
          && !m_outstanding[chan] && !m_prop_busy[chan]) begin
        set_state(chan, TbIdle);
      end
      if (m_state[chan] == TbActive && sleep_held && !m_in_flight[chan] && !m_pending[chan]
          && !m_outstanding[chan] && !m_prop_busy[chan] && !read_late) begin
        set_state(chan, TbSleeping);
        m_late_since[chan] = -1;
        sleeps++;
        if (!pwr.sleep) late_sleeps++;
      end
      if (m_state[chan] == TbSleeping && (pwr.propagate || !pwr.sleep) && !m_woken[chan]
          && !m_prop_busy[chan]
          && signed'(pwr.wake_block - m_next[chan]) <= 0) begin
        m_woken[chan] = 1'b1;
        wake_skips++;
      end
      if (m_state[chan] == TbSleeping && m_woken[chan] && !pwr.sleep) begin
        set_state(chan, TbActive);
        m_woken[chan] = 1'b0;
      end
      if (m_state[chan] == TbActive) m_last_active[chan] = cyc;
      if (m_state[chan] == TbActive && (!sleep_held || !pwr.sleep)) begin
        if (read_late) begin
          if (m_late_since[chan] < 0) m_late_since[chan] = cyc;
          else if (cyc - m_late_since[chan] > OverrunGrace) begin
            check(1'b0, $sformatf("overrun of channel %0d not reported", chan));
            set_state(chan, TbStopping);
            m_cause[chan]      = StopOverrun;
            m_late_since[chan] = -1;
          end
        end else begin
          m_late_since[chan] = -1;
        end
      end
      eligible = m_state[chan] == TbActive && !m_in_flight[chan] && !m_pending[chan]
          && age >= 1 && age <= ReadyLimit && !(m_has_epoch[chan] && m_outstanding[chan])
          && !sleep_held && !switch_held && !m_prop_busy[chan];
      if (!eligible) begin
        m_elig_since[chan] = -1;
      end else if (m_elig_since[chan] < 0) begin
        m_elig_since[chan] = cyc;
      end else if (cyc - m_elig_since[chan] > StarveLimit) begin
        check(1'b0, $sformatf("channel %0d starved", chan));
        m_elig_since[chan] = cyc;
      end
    end

    // Pick of a channel in the lane that meets its own write-back with the record open
    if (u_dut.u_job.job_state_q == 2'd0 && u_dut.u_job.settle_q == '0 && u_dut.pick_valid
        && u_dut.in_flight_q[u_dut.pick_chan] && u_dut.outstanding_q[u_dut.pick_chan]
        && wb_valid && wb.chan == u_dut.pick_chan && wb.gen == m_gen[wb.chan]
        && wb.next_has_epoch) begin
      record_races++;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) cycle();
  end

  // Phase code runs after the rising edge and leaves requests for the next cycle
  task automatic step();
    @(posedge clk);
    #0.5;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Host helpers
  task automatic start(int chan, int age, bit boundary = 1'b0, bit refuse = 1'b0);
    cmd_queue.push_back(make_start(chan, age, boundary, refuse));
    wait_commands();
  endtask

  task automatic wait_commands();
    while (cmd_queue.size() != 0 || cmd_valid) step();
    run(4);
  endtask

  task automatic stop(int chan);
    stop_request = chan;
    step();
  endtask

  task automatic stop_all();
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (m_state[chan] == TbActive) stop(chan);
    end
  endtask

  task automatic wait_idle(int limit);
    int waited;
    bit busy;
    waited = 0;
    do begin
      step();
      waited++;
      busy = 1'b0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (m_state[chan] != TbIdle || status[chan].state != ChIdle) busy = 1'b1;
      end
    end while (busy && waited < limit);
    check(!busy, "channels did not drain to idle");
    run(StateSettle + 64);
  endtask

  function automatic int idle_channel();
    for (int tries = 0; tries < 200; tries++) begin
      int chan;
      chan = int'(tb_rng_below(NumChannels));
      if (m_state[chan] == TbIdle && status[chan].state == ChIdle) return chan;
    end
    return -1;
  endfunction

  function automatic int active_channel();
    for (int tries = 0; tries < 200; tries++) begin
      int chan;
      chan = int'(tb_rng_below(NumChannels));
      if (m_state[chan] == TbActive && cyc - m_state_since[chan] > 10) return chan;
    end
    return -1;
  endfunction

  // Phases
  task automatic phase_steady(int channels, int cycles);
    overrun_allowed = 1'b0;
    w_period        = 1500;
    epoch_pct       = 30;
    lane_gap_max    = 2;
    for (int chan = 0; chan < NumChannels; chan++) ack_delay_max[chan] = 300;
    for (int count = 0; count < channels; count++) begin
      int chan;
      chan = idle_channel();
      if (chan >= 0) start(chan, (count % 5 == 4) ? -1 : 1 + int'(tb_rng_below(20)));
    end
    for (int slice = 0; slice < cycles / 2000; slice++) begin
      int chan;
      run(2000);
      case (tb_rng_below(
          4
      ))
        0: begin
          chan = active_channel();
          if (chan >= 0) stop(chan);
        end
        1: begin
          chan = idle_channel();
          if (chan >= 0) start(chan, 1 + int'(tb_rng_below(10)));
        end
        2: begin
          chan = active_channel();
          if (chan >= 0) start(chan, 3);
        end
        default: begin
          chan = idle_channel();
          if (chan >= 0) start(chan, 3, 1'b0, 1'b1);
          cfg_request = int'(tb_rng_below(NumChannels));
        end
      endcase
    end
  endtask

  task automatic phase_back_to_back();
    int first_b2b;
    stop_all();
    wait_idle(20000);
    w_period     = 1_000_000;
    epoch_pct    = 0;
    lane_gap_max = 0;
    first_b2b    = back_to_back;
    measure_gap  = 1'b1;
    max_gap      = 0;
    start(idle_channel(), 60);
    run(60 * (LaneWords + LaneExtra + SwapBudget));
    for (int count = 0; count < 3; count++) start(idle_channel(), 40);
    run(120 * (LaneWords + LaneExtra + SwapBudget));
    measure_gap = 1'b0;
    check(back_to_back - first_b2b >= 50, $sformatf(
          "only %0d back-to-back jobs", back_to_back - first_b2b));
    check(max_gap <= SwapBudget - LaneExtra, $sformatf("lane waited %0d cycles for a job", max_gap
          ));
    stop_all();
    wait_idle(20000);
  endtask

  task automatic phase_overrun();
    int first_overruns;
    int chan;
    overrun_allowed = 1'b1;
    first_overruns  = overrun_stops;
    w_period        = 200;
    epoch_pct       = 30;
    lane_gap_max    = 2;
    for (int count = 0; count < 16; count++) begin
      chan = idle_channel();
      if (chan >= 0) start(chan, 1 + int'(tb_rng_below(5)));
    end
    chan = idle_channel();
    start(chan, 70);
    run(20000);
    check(overrun_stops - first_overruns >= 10, $sformatf(
          "only %0d overrun stops", overrun_stops - first_overruns));
    stop_all();
    wait_idle(40000);

    // A channel held back by its unacknowledged record
    first_overruns      = overrun_stops;
    w_period            = 400;
    epoch_pct           = 100;
    chan                = idle_channel();
    ack_delay_max[chan] = 200_000;
    start(chan, 2);
    run(70 * 400);
    check(overrun_stops - first_overruns == 1, "record stall did not end in an overrun");
    ack_delay_max[chan] = 300;
    ack_queue.delete();
    last_due            = 0;
    m_outstanding[chan] = 1'b0;
    stale_chan          = chan_t'(chan);
    stale_gen           = m_gen[chan];
    stale_ack_request   = 1'b1;
    run(10);
    wait_idle(40000);
    overrun_allowed = 1'b0;
  endtask

  task automatic phase_restart();
    int chan;
    int first_restart;
    int waited;
    w_period            = 1500;
    epoch_pct           = 100;
    lane_gap_max        = 2;
    chan                = idle_channel();
    ack_delay_max[chan] = 3000;
    start(chan, 20, 1'b1);
    waited = 0;
    while (!(m_outstanding[chan] && m_in_flight[chan]) && waited < 20000) begin
      step();
      waited++;
    end
    check(m_outstanding[chan] && m_in_flight[chan], "no record pending for the restart");
    stop(chan);
    waited = 0;
    while (!(m_state[chan] == TbIdle && status[chan].state == ChIdle) && waited < 20000) begin
      step();
      waited++;
    end
    stale_chan    = chan_t'(chan);
    stale_gen     = m_gen[chan];
    first_restart = restart_jobs;
    cmd_queue.push_back(make_start(chan, 20, 1'b1, 1'b0));
    stale_wb_request  = 1'b1;
    stale_rec_request = 1'b1;
    stale_ack_request = 1'b1;
    wait_commands();
    check(status[chan].gen == m_gen[chan] && m_gen[chan] != stale_gen, "restart generation");
    run(3000);
    check(restart_jobs > first_restart, "restarted channel never ran");
    ack_delay_max[chan] = 300;
    stop(chan);
    wait_idle(20000);
  endtask

  task automatic wait_for(ref bit flag[NumChannels], input int chan, input bit value,
                          input int limit, input string what);
    int waited;
    waited = 0;
    while (flag[chan] != value && waited < limit) begin
      step();
      waited++;
    end
    check(flag[chan] == value, $sformatf("channel %0d: %s", chan, what));
  endtask

  // The next block of a channel in the lane becomes ready just before its write-back, which
  // brings a new epoch while the last record is still unacknowledged. We sweep the moment
  // the block completes so that one pass meets the pick tree exactly at the write-back.
  task automatic phase_record_race();
    int first_races;
    w_period     = 1_000_000;
    w_count      = 0;
    epoch_pct    = 100;
    lane_gap_max = 0;
    first_races  = record_races;
    for (int lead = 0; lead < RaceLeads; lead++) begin
      int chan;
      int hold_until;
      chan = idle_channel();
      // Step singly so the lane overrides below land before its own record time
      cmd_queue.push_back(make_start(chan, 1, 1'b1, 1'b0));
      wait_for(m_in_flight, chan, 1'b1, 2000, "first job not taken");
      check(t_accept == cyc, "job start not seen in its own cycle");

      // Record early, acknowledgement well after the write-back
      lane_rec_at = cyc + 4;
      lane_end    = cyc + LaneWords;
      while (cyc < lane_rec_at) step();
      hold_until = lane_end + AckHold;
      check(ack_queue.size() == 1 && ack_queue[0].chan == chan_t'(chan), "record not queued");
      if (ack_queue.size() == 1) ack_queue[0].due = hold_until;
      last_due = hold_until;

      // Complete the next block lead cycles before the write-back
      while (cyc < lane_end - lead - 1) step();
      write_block = write_block + block_t'(1);

      // A job shown before the acknowledgement fails in check_job
      wait_for(m_outstanding, chan, 1'b0, 2 * AckHold + LaneWords, "record never acknowledged");
      wait_for(m_in_flight, chan, 1'b1, 200, "no job after the acknowledgement");
      stop(chan);
      wait_idle(20000);
    end
    check(record_races > first_races, "no pick met the write-back of its own channel");
  endtask

  task automatic phase_break();
    int chan;
    int first_breaks;
    int running;
    phase_steady(10, 6000);
    wait_commands();
    run(20);
    running = 0;
    for (int other = 0; other < NumChannels; other++)
      running += (m_state[other] == TbActive || m_state[other] == TbSleeping);
    first_breaks  = break_stops;
    break_request = 1'b1;
    run(10);
    check(break_stops - first_breaks == running, $sformatf(
          "%0d break stops for %0d channels", break_stops - first_breaks, running));
    chan = idle_channel();
    start(chan, 2);
    check(m_refused[chan], "start during a stream break was accepted");
    wait_idle(40000);
    clear_break_request = 1'b1;
    run(4);
    start(idle_channel(), 2);
    run(3000);
    stop_all();
    wait_idle(20000);
  endtask

  function automatic bit all_parked();
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (m_state[chan] != TbIdle && m_state[chan] != TbSleeping) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int sleeping_channel();
    for (int tries = 0; tries < 200; tries++) begin
      int chan;
      chan = int'(tb_rng_below(NumChannels));
      if (m_state[chan] == TbSleeping && status[chan].state == ChSleeping) return chan;
    end
    return -1;
  endfunction

  task automatic wait_parked(int limit);
    int waited;
    waited = 0;
    while (!(all_parked() && asleep) && waited < limit) begin
      step();
      waited++;
    end
    check(all_parked() && asleep, "channels did not all go to sleep");
  endtask

  // One off interval: sleep before Boff, memories off, starts and stops, propagation to W
  task automatic off_interval(bit start_in_sleep, bit start_in_off, int start_in_wake,
                              bit stop_in_off, bit stop_in_wake);
    int chan;
    int other;
    int waited;
    pwr.off_block = write_block + block_t'(2 + tb_rng_below(4));
    pwr.sleep     = 1'b1;
    sleep_since   = cyc;
    if (start_in_sleep) begin
      chan = idle_channel();
      if (chan >= 0) start(chan, -int'(tb_rng_below(8)));
    end
    wait_parked(200_000);
    run(StateSettle + 64);

    // Memories off while the writer runs on
    mem_sleep = 1'b1;
    w_period  = 50;
    run(300);
    if (stop_in_off) begin
      chan = sleeping_channel();
      if (chan >= 0) stop(chan);
    end
    if (start_in_off) begin
      chan = idle_channel();
      if (chan >= 0) cmd_queue.push_back(make_start(chan, -2, 1'b0, 1'b0));

      // A start before Boff runs out of the woken ring and then sleeps like the others
      other = idle_channel();
      if (other >= 0 && other != chan) begin
        cmd_queue.push_back(
            make_start(other, age_of(pwr.off_block - block_t'(1 + tb_rng_below(3))), 1'b0, 1'b0));
      end
      run(200);
      check(!cmd_ready, "command taken while the contexts sleep");
    end
    w_period  = 1500;
    mem_sleep = 1'b0;
    wait_commands();
    run(20);

    // Propagation
    pwr.wake_block = write_block + block_t'(2 + tb_rng_below(3));
    pwr.propagate  = 1'b1;
    prop_since     = cyc;
    stop_on_wake   = stop_in_wake;
    // A start before the wake block is propagated, one after it is not
    if (start_in_wake != 0) begin
      int after_wake;
      after_wake = -int'(signed'(pwr.wake_block - write_block)) - 1;
      chan       = idle_channel();
      if (chan >= 0) start(chan, (start_in_wake == 1) ? -1 : after_wake);
    end
    waited = 0;
    while (!(prop_done && cyc - prop_since > 8) && waited < 20000) begin
      step();
      waited++;
    end
    check(prop_done, "propagation never done");
    stop_on_wake  = 1'b0;
    pwr.sleep     = 1'b0;
    pwr.propagate = 1'b0;

    // A start inside the interval after the wake is held, sleeps and is propagated in ON
    chan          = idle_channel();
    if (chan >= 0) begin
      block_t first;
      first = pwr.off_block + block_t'(tb_rng_below(32'(pwr.wake_block - pwr.off_block)));
      start(chan, age_of(first));
    end
    run(StateSettle + 64);
    for (int other = 0; other < NumChannels; other++) begin
      check(m_state[other] != TbSleeping && status[other].state != ChSleeping, $sformatf(
            "channel %0d still sleeping after the wake", other));
    end
  endtask

  task automatic phase_sleep();
    overrun_allowed = 1'b0;
    w_period        = 1500;
    epoch_pct       = 40;
    lane_gap_max    = 2;
    for (int chan = 0; chan < NumChannels; chan++) ack_delay_max[chan] = 300;
    for (int count = 0; count < 14; count++) begin
      int chan;
      chan = idle_channel();
      if (chan >= 0) start(chan, 1 + int'(tb_rng_below(8)));
    end
    run(4000);
    off_interval(1'b1, 1'b0, 0, 1'b0, 1'b0);
    run(6000);
    off_interval(1'b0, 1'b1, 1, 1'b1, 1'b0);
    run(6000);
    off_interval(1'b1, 1'b0, 2, 1'b0, 1'b1);
    run(6000);
    for (int round = 0; round < 3; round++) begin
      off_interval(tb_rng_below(2) != 0, tb_rng_below(2) != 0, int'(tb_rng_below(3)), tb_rng_below(2
                   ) != 0, tb_rng_below(2) != 0);
      run(3000 + int'(tb_rng_below(4000)));
    end
    stop_all();
    wait_idle(40000);
  endtask

  // A stream break stops sleeping channels like active ones
  task automatic phase_sleep_break();
    int first_breaks;
    int running;
    w_period = 1500;
    for (int count = 0; count < 8; count++) begin
      int chan;
      chan = idle_channel();
      if (chan >= 0) start(chan, 1 + int'(tb_rng_below(8)));
    end
    run(3000);
    pwr.off_block = write_block + block_t'(3);
    pwr.sleep     = 1'b1;
    sleep_since   = cyc;
    wait_parked(200_000);
    run(20);
    running = 0;
    for (int other = 0; other < NumChannels; other++)
      running += (m_state[other] == TbActive || m_state[other] == TbSleeping);
    first_breaks  = break_stops;
    break_request = 1'b1;
    run(10);
    check(break_stops - first_breaks == running, $sformatf(
          "%0d break stops for %0d sleeping channels", break_stops - first_breaks, running));
    wait_idle(40000);
    clear_break_request = 1'b1;
    pwr.sleep           = 1'b0;
    run(4);
  endtask

  // Rate switch at block B, with records held open across it
  task automatic phase_rescale(int slow_acks);
    int chan;
    int waited;
    overrun_allowed = 1'b0;
    w_period        = 1500;
    epoch_pct       = 60;
    lane_gap_max    = 2;
    for (int count = 0; count < 12; count++) begin
      chan = idle_channel();
      if (chan >= 0) start(chan, 1 + int'(tb_rng_below(6)));
    end
    for (int count = 0; count < slow_acks; count++) begin
      chan = active_channel();
      if (chan >= 0) ack_delay_max[chan] = 4000;
    end
    run(3000);
    rs.block           = write_block + block_t'(4);
    rs.scale.inc_scale = 32'h0080_0000 + tb_rng_below(32'h0100_0000);
    rs.scale.dead      = tb_rng_below(32'h0000_1000);
    chan               = idle_channel();
    if (chan >= 0) begin
      cmd_queue.push_back(make_start(chan, -6, 1'b0, 1'b0));
      wait_commands();
    end
    rs.armed = 1'b1;
    chan     = idle_channel();
    if (chan >= 0) start(chan, 1);
    if (chan >= 0) check(m_refused[chan], "start while armed was accepted");
    while (signed'(write_block - rs.block) < 0) step();
    run(int'(tb_rng_below(200)));
    rs.go    = 1'b1;
    go_since = cyc;
    waited   = 0;
    while (!rs_done && waited < 200_000) begin
      step();
      waited++;
    end
    check(rs_done, "rate switch never done");
    run(2);
    rs.go    = 1'b0;
    rs.armed = 1'b0;
    for (int other = 0; other < NumChannels; other++) begin
      m_switched[other]    = 1'b0;
      m_rescaled[other]    = 1'b0;
      m_held[other]        = 1'b0;
      m_told[other]        = 1'b0;
      ack_delay_max[other] = 300;
    end
    run(6000);
    stop_all();
    wait_idle(40000);
  endtask

  // Pending CH_TRACK settings around the channels' boundaries
  task automatic phase_at_epoch();
    w_period     = 1500;
    epoch_pct    = 70;
    lane_gap_max = 2;
    for (int count = 0; count < 10; count++) begin
      int chan;
      chan = idle_channel();
      if (chan >= 0) start(chan, 1 + int'(tb_rng_below(6)));
    end
    for (int slice = 0; slice < 60; slice++) begin
      run(500);
      for (int count = 0; count < 4; count++)
      cfg_request = active_channel() >= 0 ? active_channel() : 0;
    end
    stop_all();
    wait_idle(40000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_rng_seed(seed);
    cyc                  = 0;
    write_block          = 32'hFFFF_FF00 + tb_rng_below(256);
    stream_break         = 1'b0;
    brk                  = 1'b0;
    cmd_valid            = 1'b0;
    cmd                  = '0;
    stop_valid           = 1'b0;
    stop_chan            = '0;
    job_ready            = 1'b0;
    wb_valid             = 1'b0;
    wb                   = '0;
    rec_valid            = 1'b0;
    rec                  = '0;
    ack_valid            = 1'b0;
    ack                  = '0;
    spacing_refused      = 1'b0;
    spacing_refused_chan = '0;
    pwr                  = '0;
    rs                   = '0;
    mem_sleep            = 1'b0;
    mem_wake_at          = 0;
    rescale_ready        = 1'b0;
    rescale_ready_pct    = 60;
    track_pend           = '0;
    sleep_since          = 0;
    go_since             = 0;
    prop_since           = 0;
    stop_on_wake         = 1'b0;
    stop_request         = -1;
    cfg_request          = -1;
    break_request        = 1'b0;
    clear_break_request  = 1'b0;
    break_deadline       = -1;
    last_job_chan        = -1;
    last_due             = 0;
    t_accept             = 0;
    w_count              = 0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      track_cfg[chan]     = track_cfg_t'(tb_rng_word());
      code_cfg[chan]      = chan_code_cfg_t'(tb_rng_word());
      rate_version[chan]  = 0;
      m_state[chan]       = TbIdle;
      m_gen[chan]         = '0;
      m_cause[chan]       = StopNone;
      m_elig_since[chan]  = -1;
      m_late_since[chan]  = -1;
      m_last_active[chan] = -1;
      m_state_since[chan] = 0;
      ack_delay_max[chan] = 300;
      m_woken[chan]       = 1'b0;
      m_prop_busy[chan]   = 1'b0;
      m_switched[chan]    = 1'b0;
      m_rescaled[chan]    = 1'b0;
      m_held[chan]        = 1'b0;
      m_told[chan]        = 1'b0;
      m_told_at[chan]     = 0;
      pend_snap[chan]     = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    phase_steady(12, 60000);
    stop_all();
    wait_idle(40000);
    phase_back_to_back();
    phase_overrun();
    phase_restart();
    phase_break();
    phase_record_race();
    phase_sleep();
    phase_sleep_break();
    phase_rescale(0);
    phase_rescale(4);
    phase_at_epoch();
    run(QuietCycles);

    check(sleeps > 20 && wakes > 20 && sleep_stops > 0 && wake_skips > 0, $sformatf(
          "%0d sleeps, %0d wakes, %0d past the wake block, %0d stops while sleeping",
          sleeps,
          wakes,
          wake_skips,
          sleep_stops
          ));
    check(late_sleeps > 0 && late_wakes > 0, $sformatf(
          "%0d channels held and %0d propagated inside the last off interval after the wake",
          late_sleeps,
          late_wakes
          ));
    check(ring_wakes_seen == ring_wakes_expected && ring_wakes_expected > 0, $sformatf(
          "%0d ring wakes for %0d starts before the off block in sleep",
          ring_wakes_seen,
          ring_wakes_expected
          ));
    check(rescales > 10 && dead_advances > 0, $sformatf(
          "%0d rescales, %0d at block B", rescales, dead_advances));
    check(held_rescales > 0, "no rescale held back by an outstanding record");
    check(pending_taken > 10 && pending_kept > 10, $sformatf(
          "pending setting taken %0d times and kept back %0d times", pending_taken, pending_kept));
    check(prop_answers == prop_requests, $sformatf(
          "%0d answers for %0d requests", prop_answers, prop_requests));

    check(refusals_seen == refusals_expected, $sformatf(
          "%0d refusals seen, %0d expected", refusals_seen, refusals_expected));
    // The run must actually stop the clock for a good part of the time
    check(gated_cycles * 10 > total_cycles, $sformatf(
          "clock gated on %0d of %0d cycles", gated_cycles, total_cycles));
    $display("seed %0d: clock gated on %0d of %0d cycles", seed, gated_cycles, total_cycles);
    $display(
        "seed %0d: %0d jobs, %0d back-to-back, %0d overrun stops, %0d break stops, max gap %0d",
        seed, jobs, back_to_back, overrun_stops, break_stops, max_gap);
    $display("seed %0d: %0d write-back races", seed, record_races);
    $display("seed %0d: %0d sleeps, %0d wakes, %0d skipped, %0d sleeping stops", seed, sleeps,
             wakes, wake_skips, sleep_stops);
    $display("seed %0d: %0d held after the wake, %0d propagated in ON, %0d ring wakes", seed,
             late_sleeps, late_wakes, ring_wakes_seen);
    $display("seed %0d: %0d rescales, %0d at block B, %0d held by an outstanding record", seed,
             rescales, dead_advances, held_rescales);
    $display("seed %0d: pending setting %0d taken %0d kept", seed, pending_taken, pending_kept);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
