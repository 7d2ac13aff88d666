// Scheduler and context store of the 64 channels
//
// We keep every channel's control state in flops and its 512-bit context in two 64 x 256
// RAMs. The pick tree continuously finds the eligible channel with the oldest next block,
// and once the lane has taken a job the winner is loaded into the job register with its
// context read from RAM and its settings read from the host's window RAM. The channel in
// the lane stays a candidate, and when it wins we wait for its write-back and hand that
// context straight back. Around a duty-cycle gap or a rate switch we park channels at a
// fixed block and send their contexts through msl_sched_prop, which moves them to the wake
// block or rescales them.
`include "msl_assert.svh"

module msl_sched
  import msl_pkg::*;
  import msl_sched_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  block_t                            write_block_i,
    input  block_t                            stream_start_block_i,
    input  logic                              stream_break_i,
    input  logic                              break_i,
    input  chip_t                             code_length_i,
    input  logic                              cmd_valid_i,
    output logic                              cmd_ready_o,
    input  sched_cmd_t                        cmd_i,
    input  logic                              stop_valid_i,
    input  chan_t                             stop_chan_i,
    output logic                              set_rd_valid_o,
    output chan_t                             set_rd_chan_o,
    input  chan_settings_t                    set_rd_data_i,
    output chan_t                             rate_rd_chan_o,
    input  rates_t                            rate_rd_data_i,
    output logic                              job_valid_o,
    input  logic                              job_ready_i,
    output lane_job_t                         job_o,
    input  logic                              wb_valid_i,
    input  lane_writeback_t                   wb_i,
    input  logic                              rec_valid_i,
    input  epoch_rec_t                        rec_i,
    input  logic                              spacing_refused_i,
    input  chan_t                             spacing_refused_chan_i,
    input  logic                              ack_valid_i,
    input  epoch_ack_t                        ack_i,
    output chan_status_t    [NumChannels-1:0] status_o,
    output logic            [NumChannels-1:0] active_o,
    output logic            [NumChannels-1:0] stopped_o,
    output logic                              refused_o,
    input  pwr_sched_t                        pwr_i,
    output logic                              asleep_o,
    output logic                              prop_done_o,
    output logic                              ring_wake_o,
    input  logic                              mem_sleep_i,
    input  logic                              awake_i,
    output logic                              clk_req_o,
    input  rs_sched_t                         rs_i,
    output logic                              rs_done_o,
    output logic                              rescale_valid_o,
    input  logic                              rescale_ready_i,
    output rescale_req_t                      rescale_o
);

  // Ages are write_block - next_block, and 1 to ReadyLimit is schedulable
  localparam int unsigned AgeW = 6;
  localparam int unsigned ReadyLimit = 62;
  // The tree is always built for the full channel count. A smaller build leaves the upper
  // inputs invalid, so the winner and its latency stay those of the full tree.
  localparam int unsigned TreeInputs = msl_pkg::NumChannels;

  // Per-channel state
  chan_state_e                             state_q            [NumChannels];
  chan_state_e                             state_d            [NumChannels];
  gen_t                                    gen_q              [NumChannels];
  block_t                                  next_block_q       [NumChannels];
  stop_cause_e                             cause_q            [NumChannels];
  logic        [NumChannels-1:0]           has_epoch_q;
  logic        [NumChannels-1:0]           outstanding_q;
  logic        [NumChannels-1:0]           refused_q;
  logic        [NumChannels-1:0]           spacing_refused_q;
  logic        [NumChannels-1:0]           in_flight_q;
  logic        [NumChannels-1:0]           prefetched_q;
  logic        [NumChannels-1:0]           stopped_q;
  logic        [NumChannels-1:0]           woken_q;
  logic        [NumChannels-1:0]           prop_busy_q;
  logic        [NumChannels-1:0]           rescaled_q;
  logic        [NumChannels-1:0]           loop_told_q;

  // Candidate stage
  logic        [NumChannels-1:0]           quiet;
  logic        [NumChannels-1:0]           switched;
  logic        [NumChannels-1:0]           sleep_hold;
  logic        [NumChannels-1:0]           rescale_hold;
  logic        [NumChannels-1:0]           go_sleep;
  logic        [NumChannels-1:0]           held;
  logic                                    hold_edge;
  logic        [NumChannels-1:0]           eligible_d;
  logic        [NumChannels-1:0]           eligible_q;
  logic        [NumChannels-1:0]           overrun_q;
  logic        [NumChannels-1:0][AgeW-1:0] age_q;
  logic        [ TreeInputs-1:0]           tree_valid;
  logic        [ TreeInputs-1:0][AgeW-1:0] tree_age;
  logic                                    pick_valid;
  chan_t                                   pick_chan;
  logic        [       AgeW-1:0]           pick_age;

  // Commit stage and job register
  logic                                    can_pick;
  logic                                    commit_read;
  logic                                    forward_hit;
  logic                                    wait_done;
  logic                                    wait_ok;
  logic                                    abort;
  logic                                    job_take;
  logic                                    job_busy;
  logic                                    job_waiting;
  chan_t                                   job_chan;
  gen_t                                    job_gen;
  block_t                                  job_block;
  logic                                    job_work;

  // Events after the generation check
  logic                                    wb_accept;
  logic                                    rec_accept;

  // Context store
  logic                                    ram_read;
  context_t                                ram_rdata;
  logic                                    wb_pending;
  chan_t                                   wb_pending_chan;
  context_t                                wb_pending_ctx;
  logic                                    cmd_pending;
  chan_t                                   cmd_chan;
  logic                                    init_accept;
  logic                                    init_refuse;
  logic                                    init_has_epoch;
  block_t                                  init_block;
  context_t                                init_ctx;
  logic        [NumChannels-1:0]           wake_skip;
  logic                                    prop_cand_any;
  logic                                    prop_read;
  chan_t                                   prop_sel_chan;
  logic                                    prop_req_valid;
  logic                                    prop_rsp_valid;
  prop_rsp_t                               prop_rsp;
  logic                                    prop_write_wake;
  logic                                    prop_write_rescale;
  logic                                    prop_write;
  logic                                    rescale_take;
  logic                                    pick_rescaled_late;

  // Event fields the scheduler does not read, and the answer's generation, which the store
  // has already checked
  logic                                    unused_events;
  assign unused_events = ^{wb_i.next_epoch, rec_i.epoch, rec_i.acc, rec_i.cfg, rec_i.cfg_changed,
                           rec_i.latch_marker, ack_i.epoch, prop_rsp.gen};

  // Candidates
  msl_sched_elig #(
      .NumChannels(NumChannels),
      .AgeW       (AgeW),
      .ReadyLimit (ReadyLimit)
  ) u_elig (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .write_block_i       (write_block_i),
      .stream_start_block_i(stream_start_block_i),
      .sleep_i             (pwr_i.sleep),
      .off_block_i         (pwr_i.off_block),
      .wake_block_i        (pwr_i.wake_block),
      .go_i                (rs_i.go),
      .switch_block_i      (rs_i.block),
      .state_i             (state_q),
      .next_block_i        (next_block_q),
      .has_epoch_i         (has_epoch_q),
      .outstanding_i       (outstanding_q),
      .in_flight_i         (in_flight_q),
      .prefetched_i        (prefetched_q),
      .prop_busy_i         (prop_busy_q),
      .rescaled_i          (rescaled_q),
      .loop_told_i         (loop_told_q),
      .quiet_o             (quiet),
      .switched_o          (switched),
      .sleep_hold_o        (sleep_hold),
      .rescale_hold_o      (rescale_hold),
      .go_sleep_o          (go_sleep),
      .held_o              (held),
      .hold_edge_o         (hold_edge),
      .eligible_next_o     (eligible_d),
      .eligible_o          (eligible_q),
      .overrun_o           (overrun_q),
      .age_o               (age_q)
  );

  always_comb begin
    tree_valid                  = '0;
    tree_age                    = '0;
    tree_valid[NumChannels-1:0] = eligible_q;
    tree_age[NumChannels-1:0]   = age_q;
  end

  msl_sched_pick #(
      .AgeW(AgeW)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tree_valid),
      .age_i  (tree_age),
      .valid_o(pick_valid),
      .chan_o (pick_chan),
      .age_o  (pick_age)
  );

  // Commit and job register
  msl_sched_job #(
      .NumChannels(NumChannels)
  ) u_job (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pick_valid_i        (pick_valid),
      .pick_chan_i         (pick_chan),
      .eligible_i          (eligible_q),
      .overrun_i           (overrun_q),
      .held_i              (held),
      .hold_edge_i         (hold_edge),
      .pick_rescaled_late_i(pick_rescaled_late),
      .state_i             (state_q),
      .gen_i               (gen_q),
      .next_block_i        (next_block_q),
      .prefetched_i        (prefetched_q),
      .in_flight_i         (in_flight_q),
      .has_epoch_i         (has_epoch_q),
      .outstanding_i       (outstanding_q),
      .break_i             (break_i),
      .stop_valid_i        (stop_valid_i),
      .stop_chan_i         (stop_chan_i),
      .wb_valid_i          (wb_valid_i),
      .wb_chan_i           (wb_i.chan),
      .wb_next_has_epoch_i (wb_i.next_has_epoch),
      .wb_ctx_i            (wb_i.ctx),
      .wb_accept_i         (wb_accept),
      .rec_accept_i        (rec_accept),
      .rec_chan_i          (rec_i.chan),
      .init_accept_i       (init_accept),
      .init_chan_i         (cmd_chan),
      .ram_awake_i         (awake_i),
      .prop_write_i        (prop_write),
      .wb_pending_i        (wb_pending),
      .wb_pending_chan_i   (wb_pending_chan),
      .wb_pending_ctx_i    (wb_pending_ctx),
      .ram_rdata_i         (ram_rdata),
      .rate_rd_chan_o      (rate_rd_chan_o),
      .rate_rd_data_i      (rate_rd_data_i),
      .set_rd_valid_o      (set_rd_valid_o),
      .set_rd_chan_o       (set_rd_chan_o),
      .set_rd_data_i       (set_rd_data_i),
      .job_valid_o         (job_valid_o),
      .job_ready_i         (job_ready_i),
      .job_o               (job_o),
      .can_pick_o          (can_pick),
      .commit_read_o       (commit_read),
      .forward_hit_o       (forward_hit),
      .wait_done_o         (wait_done),
      .wait_ok_o           (wait_ok),
      .abort_o             (abort),
      .job_take_o          (job_take),
      .job_busy_o          (job_busy),
      .job_waiting_o       (job_waiting),
      .job_chan_o          (job_chan),
      .job_gen_o           (job_gen),
      .job_block_o         (job_block),
      .work_pending_o      (job_work)
  );

  // Context store, commands and propagation
  // Sleeping channels are propagated in WAKE, and in ON those that were held inside the last
  // off interval after the end of WAKE.
  logic prop_open;

  assign ram_read  = commit_read && !forward_hit;
  assign prop_open = pwr_i.propagate || !pwr_i.sleep;

  msl_sched_store #(
      .NumChannels(NumChannels)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .code_length_i       (code_length_i),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_ready_o         (cmd_ready_o),
      .cmd_i               (cmd_i),
      .cmd_hold_i          (asleep_o),
      .stream_break_i      (stream_break_i),
      .break_i             (break_i),
      .propagate_i         (prop_open),
      .wake_block_i        (pwr_i.wake_block),
      .armed_i             (rs_i.armed),
      .switch_block_i      (rs_i.block),
      .scale_i             (rs_i.scale),
      .mem_sleep_i         (mem_sleep_i),
      .awake_i             (awake_i),
      .state_i             (state_q),
      .gen_i               (gen_q),
      .next_block_i        (next_block_q),
      .woken_i             (woken_q),
      .prop_busy_i         (prop_busy_q),
      .rescaled_i          (rescaled_q),
      .loop_told_i         (loop_told_q),
      .quiet_i             (quiet),
      .sleep_hold_i        (sleep_hold),
      .rescale_hold_i      (rescale_hold),
      .wb_accept_i         (wb_accept),
      .wb_chan_i           (wb_i.chan),
      .wb_ctx_i            (wb_i.ctx),
      .ram_read_i          (ram_read),
      .pick_chan_i         (pick_chan),
      .ram_rdata_o         (ram_rdata),
      .wb_pending_o        (wb_pending),
      .wb_pending_chan_o   (wb_pending_chan),
      .wb_pending_ctx_o    (wb_pending_ctx),
      .cmd_pending_o       (cmd_pending),
      .cmd_chan_o          (cmd_chan),
      .init_accept_o       (init_accept),
      .init_refuse_o       (init_refuse),
      .init_has_epoch_o    (init_has_epoch),
      .init_block_o        (init_block),
      .init_ctx_o          (init_ctx),
      .wake_skip_o         (wake_skip),
      .prop_cand_any_o     (prop_cand_any),
      .prop_read_o         (prop_read),
      .prop_sel_chan_o     (prop_sel_chan),
      .prop_req_valid_o    (prop_req_valid),
      .prop_rsp_valid_o    (prop_rsp_valid),
      .prop_rsp_o          (prop_rsp),
      .prop_write_wake_o   (prop_write_wake),
      .prop_write_rescale_o(prop_write_rescale),
      .prop_write_o        (prop_write),
      .rescale_valid_o     (rescale_valid_o),
      .rescale_ready_i     (rescale_ready_i),
      .rescale_o           (rescale_o),
      .rescale_take_o      (rescale_take),
      .pick_rescaled_late_o(pick_rescaled_late)
  );

  // Channel state
  msl_sched_chan #(
      .NumChannels(NumChannels)
  ) u_chan (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .break_i             (break_i),
      .sleep_i             (pwr_i.sleep),
      .go_i                (rs_i.go),
      .wake_block_i        (pwr_i.wake_block),
      .stop_valid_i        (stop_valid_i),
      .stop_chan_i         (stop_chan_i),
      .wb_valid_i          (wb_valid_i),
      .wb_chan_i           (wb_i.chan),
      .wb_gen_i            (wb_i.gen),
      .wb_next_has_epoch_i (wb_i.next_has_epoch),
      .rec_valid_i         (rec_valid_i),
      .rec_chan_i          (rec_i.chan),
      .rec_gen_i           (rec_i.gen),
      .ack_valid_i         (ack_valid_i),
      .ack_chan_i          (ack_i.chan),
      .ack_gen_i           (ack_i.gen),
      .spacing_refused_i   (spacing_refused_i),
      .spacing_chan_i      (spacing_refused_chan_i),
      .init_accept_i       (init_accept),
      .init_refuse_i       (init_refuse),
      .init_chan_i         (cmd_chan),
      .init_block_i        (init_block),
      .init_has_epoch_i    (init_has_epoch),
      .commit_i            (can_pick),
      .pick_chan_i         (pick_chan),
      .abort_i             (abort),
      .job_take_i          (job_take),
      .job_chan_i          (job_chan),
      .job_block_i         (job_block),
      .prop_read_i         (prop_read),
      .prop_sel_chan_i     (prop_sel_chan),
      .prop_rsp_valid_i    (prop_rsp_valid),
      .prop_rsp_chan_i     (prop_rsp.chan),
      .prop_rsp_has_epoch_i(prop_rsp.has_epoch),
      .prop_write_wake_i   (prop_write_wake),
      .prop_write_rescale_i(prop_write_rescale),
      .wake_skip_i         (wake_skip),
      .rescale_take_i      (rescale_take),
      .rescale_chan_i      (rescale_o.chan),
      .rescale_gen_i       (rescale_o.gen),
      .overrun_i           (overrun_q),
      .quiet_i             (quiet),
      .go_sleep_i          (go_sleep),
      .wb_accept_o         (wb_accept),
      .rec_accept_o        (rec_accept),
      .state_o             (state_q),
      .state_next_o        (state_d),
      .gen_o               (gen_q),
      .next_block_o        (next_block_q),
      .cause_o             (cause_q),
      .has_epoch_o         (has_epoch_q),
      .outstanding_o       (outstanding_q),
      .refused_o           (refused_q),
      .spacing_refused_o   (spacing_refused_q),
      .in_flight_o         (in_flight_q),
      .prefetched_o        (prefetched_q),
      .stopped_o           (stopped_q),
      .woken_o             (woken_q),
      .prop_busy_o         (prop_busy_q),
      .rescaled_o          (rescaled_q),
      .loop_told_o         (loop_told_q),
      .refuse_pulse_o      (refused_o)
  );

  // Status
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      status_o[chan].state           = state_q[chan];
      status_o[chan].gen             = gen_q[chan];
      status_o[chan].cause           = cause_q[chan];
      status_o[chan].refused         = refused_q[chan];
      status_o[chan].spacing_refused = spacing_refused_q[chan];
      active_o[chan]                 = (state_q[chan] != ChIdle);
    end
  end

  assign stopped_o = stopped_q;

  // Sleep, wake and switch status, and the clock request
  msl_sched_power #(
      .NumChannels(NumChannels)
  ) u_power (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .write_block_i       (write_block_i),
      .stream_start_block_i(stream_start_block_i),
      .stream_break_i      (stream_break_i),
      .break_i             (break_i),
      .cmd_valid_i         (cmd_valid_i),
      .stop_valid_i        (stop_valid_i),
      .wb_valid_i          (wb_valid_i),
      .rec_valid_i         (rec_valid_i),
      .spacing_refused_i   (spacing_refused_i),
      .ack_valid_i         (ack_valid_i),
      .sleep_i             (pwr_i.sleep),
      .propagate_i         (pwr_i.propagate),
      .off_block_i         (pwr_i.off_block),
      .go_i                (rs_i.go),
      .armed_i             (rs_i.armed),
      .mem_sleep_i         (mem_sleep_i),
      .awake_i             (awake_i),
      .state_i             (state_q),
      .state_next_i        (state_d),
      .woken_i             (woken_q),
      .prop_busy_i         (prop_busy_q),
      .in_flight_i         (in_flight_q),
      .quiet_i             (quiet),
      .sleep_hold_i        (sleep_hold),
      .switched_i          (switched),
      .eligible_i          (eligible_q),
      .overrun_i           (overrun_q),
      .stopped_i           (stopped_q),
      .wake_skip_i         (wake_skip),
      .go_sleep_i          (go_sleep),
      .refused_i           (refused_o),
      .init_accept_i       (init_accept),
      .init_block_i        (init_block),
      .cmd_pending_i       (cmd_pending),
      .wb_pending_i        (wb_pending),
      .job_busy_i          (job_busy),
      .job_work_i          (job_work),
      .prop_read_i         (prop_read),
      .prop_cand_any_i     (prop_cand_any),
      .prop_req_valid_i    (prop_req_valid),
      .prop_rsp_valid_i    (prop_rsp_valid),
      .rescale_valid_i     (rescale_valid_o),
      .asleep_o            (asleep_o),
      .prop_done_o         (prop_done_o),
      .rs_done_o           (rs_done_o),
      .ring_wake_o         (ring_wake_o),
      .clk_req_o           (clk_req_o)
  );

  // Assertions
  `MSL_ASSERT(PickOnlyActive, can_pick |-> (state_q[pick_chan] == ChActive), clk_i, rst_ni)
  `MSL_ASSERT(NeverPickStopping, can_pick |-> (state_d[pick_chan] != ChStopping), clk_i, rst_ni)
  `MSL_ASSERT(OneJobPerChannel, job_take |-> !in_flight_q[job_chan], clk_i, rst_ni)
  `MSL_ASSERT(NoDoubleCommit, can_pick |-> !prefetched_q[pick_chan], clk_i, rst_ni)
  `MSL_ASSERT(PickAgeReady, pick_valid |-> (pick_age != '0) && (pick_age <= AgeW'(ReadyLimit)),
              clk_i, rst_ni)

  // Pick, context reads and the job register, also proved in formal/sched
  `MSL_ASSERT(PickStaysActive, can_pick |-> (state_d[pick_chan] == ChActive), clk_i, rst_ni)
  `MSL_ASSERT(ReadOnlyActive,
              ram_read |-> (state_q[pick_chan] == ChActive) && (state_d[pick_chan] == ChActive),
              clk_i, rst_ni)
  `MSL_ASSERT(
      WaitOnlyActive,
      wait_done && wait_ok |-> (state_q[job_chan] == ChActive) && (state_d[job_chan] == ChActive),
      clk_i, rst_ni)
  `MSL_ASSERT(JobOwner, prefetched_q == (!job_busy ? '0 : (NumChannels'(1) << job_chan)), clk_i,
              rst_ni)
  `MSL_ASSERT(
      JobCurrent,
      job_busy |-> (state_q[job_chan] != ChIdle) && (job_gen == gen_q[job_chan]) && (job_block + BlockW'(1) == next_block_q[job_chan]),
      clk_i, rst_ni)
  `MSL_ASSERT(JobWaitsForLane, job_busy |-> (job_waiting == in_flight_q[job_chan]), clk_i, rst_ni)

  `MSL_ASSERT(NeverPickSleeping, can_pick |-> (state_q[pick_chan] != ChSleeping), clk_i, rst_ni)
  `MSL_ASSERT(NeverPickHeld, can_pick |-> !sleep_hold[pick_chan] && !rescale_hold[pick_chan],
              clk_i, rst_ni)
  `MSL_ASSERT(RescaleAged, can_pick |-> !pick_rescaled_late, clk_i, rst_ni)
  `MSL_ASSERT(
      PropReadOnlyParked,
      prop_read |-> ((state_q[prop_sel_chan] == ChSleeping) && prop_open) || ((state_q[prop_sel_chan] == ChActive) && rescale_hold[prop_sel_chan] && quiet[prop_sel_chan]),
      clk_i, rst_ni)

  for (genvar chan = 0; chan < NumChannels; chan++) begin : gen_chan_checks
    `MSL_ASSERT(SleepingNotInLane,
                (state_q[chan] == ChSleeping) |-> !in_flight_q[chan] && !prefetched_q[chan], clk_i,
                rst_ni)
    `MSL_ASSERT(InFlightNotIdle, in_flight_q[chan] |-> (state_q[chan] != ChIdle), clk_i, rst_ni)
  end

  // Pick history, kept in simulation and in the formal build
`ifndef SYNTHESIS
  `define MSL_SCHED_PICK_HISTORY
`elsif FORMAL
  `define MSL_SCHED_PICK_HISTORY
`endif

`ifdef MSL_SCHED_PICK_HISTORY
  // Eligibility, full age and next block of every channel in each cycle of the tree latency,
  // the oldest entry being the one the current winner was chosen from
  logic   [PickLatency-1:0][NumChannels-1:0] seen_eligible_q;
  block_t                                    seen_age_q      [PickLatency][NumChannels];
  block_t                                    seen_block_q    [PickLatency][NumChannels];
  logic   [NumChannels-1:0]                  steady;
  logic   [NumChannels-1:0]                  above_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_eligible_q <= '0;
    end else begin
      seen_eligible_q <= {seen_eligible_q[PickLatency-2:0], eligible_d};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      seen_age_q[0][chan]   <= write_block_i - next_block_q[chan];
      seen_block_q[0][chan] <= next_block_q[chan];
    end
    for (int stage = 1; stage < PickLatency; stage++) begin
      seen_age_q[stage]   <= seen_age_q[stage-1];
      seen_block_q[stage] <= seen_block_q[stage-1];
    end
  end

  // Eligible now and in every cycle the tree has seen, and numbered above the winner
  always_comb begin
    steady = eligible_d;
    for (int stage = 0; stage < PickLatency; stage++) begin
      steady = steady & seen_eligible_q[stage];
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      above_pick[chan] = (chan_t'(chan) > pick_chan);
    end
  end
`endif
  `undef MSL_SCHED_PICK_HISTORY

`ifndef SYNTHESIS
  // Shadow of the RAM contents including buffered writes. A job must carry exactly what
  // a read after every pending write would return, whether forwarded or read.
  context_t shadow_q[NumChannels];

  always_ff @(posedge clk_i) begin
    if (wb_accept) begin
      shadow_q[wb_i.chan] <= wb_i.ctx;
    end
    if (init_accept) begin
      shadow_q[cmd_chan] <= init_ctx;
    end
    if (prop_write) begin
      shadow_q[prop_rsp.chan] <= prop_rsp.ctx;
    end
  end

  `MSL_ASSERT(ForwardMatchesRam, job_valid_o |-> (job_o.ctx == shadow_q[job_o.chan]), clk_i, rst_ni)

  // The winner was eligible when the tree sampled it, and its next block has not moved since
  `MSL_ASSERT(
      PickWasSeen,
      can_pick |-> seen_eligible_q[PickLatency-1][pick_chan] && (AgeW'(seen_age_q[PickLatency-1][pick_chan]) == pick_age) && (next_block_q[pick_chan] == seen_block_q[PickLatency-1][pick_chan]),
      clk_i, rst_ni)

  // Earliest deadline. A channel eligible over the whole tree latency keeps its next block,
  // and when sampled it was younger than the winner, or as old with a higher number.
  for (genvar chan = 0; chan < NumChannels; chan++) begin : gen_pick_checks
    `MSL_ASSERT(PickOldest,
                can_pick && steady[chan] && (pick_chan != chan_t'(chan))
                |-> (next_block_q[chan] == seen_block_q[PickLatency-1][chan])
                && ((seen_age_q[PickLatency-1][chan] < seen_age_q[PickLatency-1][pick_chan])
                || ((seen_age_q[PickLatency-1][chan] == seen_age_q[PickLatency-1][pick_chan])
                && above_pick[chan])),
                clk_i, rst_ni)
  end
`endif

`ifdef FORMAL
  // Pick and context reads
  always_comb begin
    if (rst_ni) begin
      if (can_pick) begin
        assert (state_q[pick_chan] == ChActive);
        assert (state_d[pick_chan] == ChActive);
        assert (!prefetched_q[pick_chan]);
        assert (state_q[pick_chan] != ChSleeping);
        assert (!sleep_hold[pick_chan] && !rescale_hold[pick_chan]);
        assert (!pick_rescaled_late);
      end
      if (prop_read) begin
        assert (((state_q[prop_sel_chan] == ChSleeping) && prop_open)
            || ((state_q[prop_sel_chan] == ChActive) && rescale_hold[prop_sel_chan]
            && quiet[prop_sel_chan]));
      end
      if (ram_read) begin
        assert (state_q[pick_chan] == ChActive);
        assert (state_d[pick_chan] == ChActive);
      end
      if (wait_done && wait_ok) begin
        assert (state_q[job_chan] == ChActive);
        assert (state_d[job_chan] == ChActive);
      end
      if (job_take) begin
        assert (!in_flight_q[job_chan]);
      end
    end
  end

  // Earliest deadline
  always_comb begin
    if (rst_ni && can_pick) begin
      assert (seen_eligible_q[PickLatency-1][pick_chan]);
      assert (AgeW'(seen_age_q[PickLatency-1][pick_chan]) == pick_age);
      assert (next_block_q[pick_chan] == seen_block_q[PickLatency-1][pick_chan]);
      for (int chan = 0; chan < NumChannels; chan++) begin
        block_t age;
        block_t pick_block_age;
        age            = seen_age_q[PickLatency-1][chan];
        pick_block_age = seen_age_q[PickLatency-1][pick_chan];
        if (steady[chan] && (pick_chan != chan_t'(chan))) begin
          assert (next_block_q[chan] == seen_block_q[PickLatency-1][chan]);
          assert ((AgeW'(age) < pick_age) || ((AgeW'(age) == pick_age) && above_pick[chan]));
          assert ((age < pick_block_age) || ((age == pick_block_age) && above_pick[chan]));
        end
      end
    end
  end

  // Job register and channel state
  always_comb begin
    if (rst_ni) begin
      assert (prefetched_q == (!job_busy ? '0 : (NumChannels'(1) << job_chan)));
      if (job_busy) begin
        assert (32'(job_chan) < NumChannels);
        assert (state_q[job_chan] != ChIdle);
        assert (job_gen == gen_q[job_chan]);
        assert (job_block + BlockW'(1) == next_block_q[job_chan]);
        assert (job_waiting == in_flight_q[job_chan]);
      end
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (state_q[chan] == ChSleeping) begin
          assert (!in_flight_q[chan] && !prefetched_q[chan]);
        end
        if (in_flight_q[chan]) begin
          assert (state_q[chan] != ChIdle);
        end
      end
    end
  end
`endif

endmodule
