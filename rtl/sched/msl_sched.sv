// Scheduler and context store of the 64 channels
//
// We keep every channel's control state in flops and its 512-bit context in two 64 x 256
// RAMs. The pick tree continuously finds the eligible channel with the oldest next block,
// and once the lane has taken a job the winner is loaded into the job register with its
// context read from RAM. The channel in the lane stays a candidate, and when it wins we wait
// for its write-back and hand that context straight back instead of reading the RAM.
// Around a duty-cycle gap or a rate switch we park channels at a fixed block and send their
// contexts through msl_sched_prop, which moves them to the wake block or rescales them.
`include "msl_assert.svh"

module msl_sched
  import msl_pkg::*;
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
    input  track_cfg_t      [NumChannels-1:0] track_cfg_i,
    input  chan_code_cfg_t  [NumChannels-1:0] code_cfg_i,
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
    input  logic                              mem_sleep_i,
    input  logic                              awake_i,
    output logic                              clk_req_o,
    input  rs_sched_t                         rs_i,
    output logic                              rs_done_o,
    output logic                              rescale_valid_o,
    input  logic                              rescale_ready_i,
    output rescale_req_t                      rescale_o,
    input  track_pend_t     [NumChannels-1:0] track_pend_i
);

  // Ages are write_block - next_block. 1 to ReadyLimit is schedulable, OverrunAge and above
  // is overrun, and zero or negative means the block is not complete yet.
  localparam int unsigned AgeW = 6;
  localparam int unsigned ReadyLimit = 62;
  localparam int unsigned OverrunAge = 63;
  localparam int unsigned HalfW = ContextW / 2;
  localparam int unsigned BlockShift = $clog2(BlockSamples);
  localparam int unsigned PhaseW = ChipW + PhaseFracW;
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  // Cycles from the channel flops to the tree's winner
  localparam int unsigned PickLatency = 4;
  localparam int unsigned RamAddrW = $clog2(NumChannels);
  // The tree is always built for the full channel count. A smaller build leaves the upper
  // inputs invalid, so the winner and its latency stay those of the full tree.
  localparam int unsigned TreeInputs = msl_pkg::NumChannels;
  // Clocked cycles after the last event or work before the request drops
  localparam int unsigned LingerCycles = 8;
  localparam int unsigned LingerW = $clog2(LingerCycles + 1);

  // Job register states
  localparam logic [1:0] JobEmpty = 2'd0;
  localparam logic [1:0] JobRead = 2'd1;
  localparam logic [1:0] JobWait = 2'd2;
  localparam logic [1:0] JobFull = 2'd3;

  // Per-channel state
  chan_state_e                             state_q            [NumChannels];
  chan_state_e                             state_d            [NumChannels];
  gen_t                                    gen_q              [NumChannels];
  gen_t                                    gen_d              [NumChannels];
  block_t                                  next_block_q       [NumChannels];
  block_t                                  next_block_d       [NumChannels];
  stop_cause_e                             cause_q            [NumChannels];
  stop_cause_e                             cause_d            [NumChannels];
  logic        [NumChannels-1:0]           has_epoch_q;
  logic        [NumChannels-1:0]           has_epoch_d;
  logic        [NumChannels-1:0]           outstanding_q;
  logic        [NumChannels-1:0]           outstanding_d;
  logic        [NumChannels-1:0]           refused_q;
  logic        [NumChannels-1:0]           refused_d;
  logic        [NumChannels-1:0]           spacing_refused_q;
  logic        [NumChannels-1:0]           spacing_refused_d;
  logic        [NumChannels-1:0]           in_flight_q;
  logic        [NumChannels-1:0]           in_flight_d;
  logic        [NumChannels-1:0]           prefetched_q;
  logic        [NumChannels-1:0]           prefetched_d;
  logic        [NumChannels-1:0]           stopped_d;
  logic        [NumChannels-1:0]           stopped_q;
  logic        [NumChannels-1:0]           woken_q;
  logic        [NumChannels-1:0]           woken_d;
  logic        [NumChannels-1:0]           prop_busy_q;
  logic        [NumChannels-1:0]           prop_busy_d;
  logic        [NumChannels-1:0]           rescaled_q;
  logic        [NumChannels-1:0]           rescaled_d;
  logic        [NumChannels-1:0]           loop_told_q;
  logic        [NumChannels-1:0]           loop_told_d;
  logic        [NumChannels-1:0]           switched;

  // Sleep and rescale holds
  logic        [NumChannels-1:0]           quiet;
  logic        [NumChannels-1:0]           sleep_hold;
  logic        [NumChannels-1:0]           rescale_hold;
  logic        [NumChannels-1:0]           sleep_hold_q;
  logic        [NumChannels-1:0]           rescale_hold_q;
  logic        [NumChannels-1:0]           go_sleep;
  logic                                    pwr_sleep_q;
  block_t                                  pwr_off_block_q;
  logic                                    rs_go_q;
  block_t                                  rs_block_q;
  logic                                    hold_edge;

  // Candidates and pick
  logic        [NumChannels-1:0]           eligible_d;
  logic        [NumChannels-1:0]           eligible_q;
  logic        [NumChannels-1:0]           overrun_d;
  logic        [NumChannels-1:0][AgeW-1:0] age_d;
  logic        [NumChannels-1:0]           overrun_q;
  logic        [NumChannels-1:0][AgeW-1:0] age_q;
  logic        [ TreeInputs-1:0]           tree_valid;
  logic        [ TreeInputs-1:0][AgeW-1:0] tree_age;
  logic                                    pick_valid;
  chan_t                                   pick_chan;
  logic        [       AgeW-1:0]           pick_age;
  logic                                    pick_live;
  logic                                    can_pick;
  logic                                    commit_read;
  logic                                    commit_wait;
  logic                                    forward_hit;
  logic        [    SettleW-1:0]           settle_q;
  logic        [PickLatency-1:0]           recent_start_q;
  chan_t                                   recent_chan_q      [PickLatency];
  logic                                    pick_restarted;

  // Job register
  logic        [            1:0]           job_state_q;
  lane_job_t                               job_q;
  logic                                    job_take;
  logic                                    wait_done;
  logic                                    wait_ok;
  logic                                    abort;

  // Events after the generation check
  logic                                    wb_accept;
  logic                                    rec_accept;
  logic                                    ack_accept;
  logic                                    host_stop;
  logic                                    spacing_accept;

  // Context write buffer and command stage
  logic                                    wb_pending_q;
  chan_t                                   wb_pending_chan_q;
  context_t                                wb_pending_ctx_q;
  logic                                    cmd_pending_q;
  sched_cmd_t                              cmd_q;
  logic                                    cmd_apply;
  logic                                    cmd_is_init;
  logic                                    init_accept;
  logic                                    init_refuse;
  logic                                    init_has_epoch;
  context_t                                init_ctx;

  // Propagation and rescale requests
  logic        [NumChannels-1:0]           wake_skip;
  logic        [NumChannels-1:0]           prop_cand;
  logic                                    prop_read;
  chan_t                                   prop_sel_chan;
  logic        [NumChannels-1:0]           sleeping;
  logic                                    prop_port_free;
  logic                                    prop_req_valid;
  logic                                    prop_req_ready;
  prop_req_t                               prop_req;
  logic                                    prop_rsp_valid;
  prop_rsp_t                               prop_rsp;
  logic                                    prop_write;
  logic                                    prop_write_wake;
  logic                                    prop_write_rescale;
  logic                                    rescale_take;
  logic                                    pick_rescaled_late;
  logic                                    ram_awake;
  track_pend_t                             job_pend_q;
  logic                                    job_boundary_q;

  // Context RAM port
  logic                                    ram_read;
  logic                                    ram_write_wb;
  logic                                    ram_ce;
  logic                                    ram_we;
  chan_t                                   ram_addr;
  context_t                                ram_wdata;
  context_t                                ram_rdata;

  // Event fields the scheduler does not read
  logic                                    unused_events;
  assign unused_events = ^{wb_i.next_epoch, rec_i.epoch, rec_i.acc, rec_i.cfg, rec_i.cfg_changed,
                           rec_i.latch_marker, ack_i.epoch};

  // Event decode
  assign wb_accept = wb_valid_i && in_flight_q[wb_i.chan] && (wb_i.gen == gen_q[wb_i.chan]);
  assign rec_accept = rec_valid_i && (state_q[rec_i.chan] != ChIdle)
      && (rec_i.gen == gen_q[rec_i.chan]);
  assign ack_accept = ack_valid_i && (state_q[ack_i.chan] != ChIdle)
      && (ack_i.gen == gen_q[ack_i.chan]);
  assign host_stop = stop_valid_i
      && ((state_q[stop_chan_i] == ChActive) || (state_q[stop_chan_i] == ChSleeping));
  assign spacing_accept = spacing_refused_i && (state_q[spacing_refused_chan_i] != ChIdle);
  assign job_take = job_valid_o && job_ready_i;

  // Blocks older than the stream start were written before the last FIFO clear. A channel
  // whose next block is one of them is overrun, so the age limit saturates at the ring.
  block_t            stream_age;
  logic   [AgeW-1:0] stream_age_limit;

  assign stream_age       = write_block_i - stream_start_block_i;
  assign stream_age_limit = (stream_age[BlockW-1:AgeW] == '0) ? stream_age[AgeW-1:0] : '1;

  // Sleep and rescale holds
  // A channel is parked at or after Boff while the sequencer sleeps, and at or after B until it
  // has been switched while the rate switch goes.
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      block_t to_off;
      block_t to_switch;
      to_off = next_block_q[chan] - pwr_i.off_block;
      to_switch = next_block_q[chan] - rs_i.block;
      quiet[chan] = !in_flight_q[chan] && !prefetched_q[chan] && !outstanding_q[chan];
      switched[chan] = rescaled_q[chan] && loop_told_q[chan];
      sleep_hold[chan] = pwr_i.sleep && !to_off[BlockW-1];
      rescale_hold[chan] = rs_i.go && !switched[chan] && !to_switch[BlockW-1];
      go_sleep[chan]     = (state_q[chan] == ChActive) && sleep_hold[chan] && quiet[chan]
          && !prop_busy_q[chan];
    end
  end

  // The live check of the winner reads the holds one cycle late, so no winner is taken in the
  // cycle a hold starts or moves to another block.
  assign hold_edge = (pwr_i.sleep && !(pwr_sleep_q && (pwr_off_block_q == pwr_i.off_block)))
      || (rs_i.go && !(rs_go_q && (rs_block_q == rs_i.block)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_hold_q    <= '0;
      rescale_hold_q  <= '0;
      pwr_sleep_q     <= 1'b0;
      pwr_off_block_q <= '0;
      rs_go_q         <= 1'b0;
      rs_block_q      <= '0;
    end else begin
      sleep_hold_q    <= sleep_hold;
      rescale_hold_q  <= rescale_hold;
      pwr_sleep_q     <= pwr_i.sleep;
      pwr_off_block_q <= pwr_i.off_block;
      rs_go_q         <= rs_i.go;
      rs_block_q      <= rs_i.block;
    end
  end

  // Candidate ages and eligibility
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      block_t age;
      logic   ready;
      logic   late;
      logic   active;
      age = write_block_i - next_block_q[chan];
      ready = (age[BlockW-1:AgeW] == '0) && (age[AgeW-1:0] != '0)
          && (age[AgeW-1:0] <= AgeW'(ReadyLimit));
      late = !age[BlockW-1] && ((age >= BlockW'(OverrunAge))
          || ((age[BlockW-1:AgeW] == '0) && (age[AgeW-1:0] > stream_age_limit)));
      active = (state_q[chan] == ChActive);
      // The record rule of a channel in the lane is settled when its write-back arrives
      eligible_d[chan] = active && ready && !prefetched_q[chan]
          && !sleep_hold[chan] && !rescale_hold[chan]
          && (in_flight_q[chan] || !(has_epoch_q[chan] && outstanding_q[chan]));
      overrun_d[chan] = active && late && !sleep_hold[chan];
      age_d[chan] = age[AgeW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
      overrun_q  <= '0;
      age_q      <= '0;
    end else begin
      eligible_q <= eligible_d;
      overrun_q  <= overrun_d;
      age_q      <= age_d;
    end
  end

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

  // Starts the tree has not yet seen
  // A channel stopped and started again while its old entry is still in the tree would win
  // with the age of its old block, so we skip a winner started within the tree latency.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_start_q <= '0;
      for (int stage = 0; stage < PickLatency; stage++) begin
        recent_chan_q[stage] <= '0;
      end
    end else begin
      recent_start_q   <= {recent_start_q[PickLatency-2:0], init_accept};
      recent_chan_q[0] <= cmd_q.chan;
      for (int stage = 1; stage < PickLatency; stage++) begin
        recent_chan_q[stage] <= recent_chan_q[stage-1];
      end
    end
  end

  always_comb begin
    pick_restarted = 1'b0;
    for (int stage = 0; stage < PickLatency; stage++) begin
      if (recent_start_q[stage] && (recent_chan_q[stage] == pick_chan)) begin
        pick_restarted = 1'b1;
      end
    end
  end

  // Live check of the tree's winner
  always_comb begin
    logic outstanding_now;
    outstanding_now = outstanding_q[pick_chan] || (rec_accept && (rec_i.chan == pick_chan));
    pick_live = pick_valid && eligible_q[pick_chan] && !overrun_q[pick_chan]
        && (state_q[pick_chan] == ChActive) && !prefetched_q[pick_chan] && !pick_restarted
        && !break_i && !(stop_valid_i && (stop_chan_i == pick_chan))
        && !sleep_hold_q[pick_chan] && !rescale_hold_q[pick_chan] && !hold_edge
        && !pick_rescaled_late;
    if (in_flight_q[pick_chan]) begin
      // A write-back in this cycle would be missed by the wait state
      pick_live = pick_live && !(wb_valid_i && (wb_i.chan == pick_chan));
    end else begin
      pick_live = pick_live && !(has_epoch_q[pick_chan] && outstanding_now);
    end
  end

  assign can_pick    = (job_state_q == JobEmpty) && (settle_q == '0) && pick_live && ram_awake
      && !prop_write;
  assign commit_wait = can_pick && in_flight_q[pick_chan];
  assign forward_hit = wb_pending_q && (wb_pending_chan_q == pick_chan);
  assign commit_read = can_pick && !in_flight_q[pick_chan];

  // Write-back of the channel we are waiting for
  always_comb begin
    logic  outstanding_now;
    chan_t chan;
    chan = job_q.chan;
    outstanding_now = outstanding_q[chan] || (rec_accept && (rec_i.chan == chan_t'(chan)));
    wait_done = (job_state_q == JobWait) && wb_accept && (wb_i.chan == chan);
    wait_ok = (state_q[chan] == ChActive) && !overrun_q[chan] && !break_i
        && !(stop_valid_i && (stop_chan_i == chan_t'(chan)))
        && !(wb_i.next_has_epoch && outstanding_now);
  end

  assign abort          = wait_done && !wait_ok;
  assign rate_rd_chan_o = (job_state_q == JobWait) ? job_q.chan : pick_chan;

  // Job register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q    <= JobEmpty;
      job_q          <= '0;
      job_pend_q     <= '0;
      job_boundary_q <= 1'b0;
      settle_q       <= '0;
    end else begin
      if (job_take || abort) begin
        settle_q <= SettleW'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SettleW'(1);
      end

      case (job_state_q)
        JobEmpty: begin
          if (can_pick) begin
            job_q.chan     <= pick_chan;
            job_q.gen      <= gen_q[pick_chan];
            job_q.block    <= next_block_q[pick_chan];
            job_q.cfg_host <= track_cfg_i[pick_chan];
            job_pend_q     <= track_pend_i[pick_chan];
            job_boundary_q <= has_epoch_q[pick_chan];
            job_q.code_cfg <= code_cfg_i[pick_chan];
            job_q.rates    <= rate_rd_data_i;
            if (commit_wait) begin
              job_state_q <= JobWait;
            end else if (forward_hit) begin
              job_q.ctx   <= wb_pending_ctx_q;
              job_state_q <= JobFull;
            end else begin
              job_state_q <= JobRead;
            end
          end
        end
        JobRead: begin
          job_q.ctx   <= ram_rdata;
          job_state_q <= JobFull;
        end
        JobWait: begin
          if (wait_done) begin
            if (wait_ok) begin
              job_q.ctx      <= wb_i.ctx;
              job_q.cfg_host <= track_cfg_i[job_q.chan];
              job_pend_q     <= track_pend_i[job_q.chan];
              job_boundary_q <= wb_i.next_has_epoch;
              job_q.code_cfg <= code_cfg_i[job_q.chan];
              job_q.rates    <= rate_rd_data_i;
              job_state_q    <= JobFull;
            end else begin
              job_state_q <= JobEmpty;
            end
          end
        end
        default: begin
          if (job_ready_i) begin
            job_state_q <= JobEmpty;
          end
        end
      endcase
    end
  end

  assign job_valid_o = (job_state_q == JobFull);

  // Pending CH_TRACK setting
  // A block whose prompt boundary m lies at or after the pending epoch, in 16-bit modular
  // order, gets the pending setting. m is the epoch the lane gives the boundary.
  always_comb begin
    logic [EpochCountW-1:0] boundary_epoch;
    logic [EpochCountW-1:0] lead;
    boundary_epoch = job_q.ctx.epoch_count + EpochCountW'(!job_q.ctx.prompt_behind);
    lead           = boundary_epoch - job_pend_q.epoch;
    job_o          = job_q;
    if (job_boundary_q && job_pend_q.pending && !lead[EpochCountW-1]) begin
      job_o.cfg_host = job_pend_q.cfg;
    end
  end

  // Command stage
  assign cmd_ready_o = !cmd_pending_q && ram_awake;
  assign cmd_apply = cmd_pending_q && ram_awake && !ram_read && !wb_pending_q && !prop_write;
  assign cmd_is_init = (cmd_q.op == SchedCmdInit);
  assign init_refuse = cmd_apply && cmd_is_init && (cmd_q.refuse
      || (state_q[cmd_q.chan] != ChIdle) || stream_break_i || break_i || rs_i.armed);
  assign init_accept = cmd_apply && cmd_is_init && !init_refuse;
  assign init_ctx = context_init(cmd_q);

  // First block holds a boundary when the phase after 1024 samples reaches L chips
  always_comb begin
    logic [PhaseW:0] phase_end;
    logic [PhaseW:0] code_end;
    phase_end      = {1'b0, cmd_q.code_phase} + ((PhaseW + 1)'(cmd_q.code_inc) << BlockShift);
    code_end       = {1'b0, code_length_i, PhaseFracW'(0)};
    init_has_epoch = (phase_end >= code_end);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= 1'b0;
      cmd_q         <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_pending_q <= 1'b1;
      cmd_q         <= cmd_i;
    end else if (cmd_apply) begin
      cmd_pending_q <= 1'b0;
    end
  end

  // Write-back buffer, drained whenever the pick leaves the RAM port free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pending_q      <= 1'b0;
      wb_pending_chan_q <= '0;
      wb_pending_ctx_q  <= '0;
    end else if (wb_accept) begin
      wb_pending_q      <= 1'b1;
      wb_pending_chan_q <= wb_i.chan;
      wb_pending_ctx_q  <= wb_i.ctx;
    end else if (ram_write_wb) begin
      wb_pending_q <= 1'b0;
    end
  end

  // The power controller tells when the contexts have settled after a wake
  assign ram_awake = awake_i;

  // Propagation and rescale candidates
  // A sleeping channel already at or past the wake block needs no propagation.
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      block_t to_wake;
      logic   wake_due;
      logic   rescale_due;
      to_wake = pwr_i.wake_block - next_block_q[chan];
      wake_due = pwr_i.propagate && (state_q[chan] == ChSleeping) && !woken_q[chan]
          && !prop_busy_q[chan];
      rescale_due = rescale_hold[chan] && !sleep_hold[chan] && (state_q[chan] == ChActive)
          && quiet[chan]
          && !prop_busy_q[chan] && !rescaled_q[chan] && !loop_told_q[chan];
      wake_skip[chan] = wake_due && (to_wake[BlockW-1] || (to_wake == '0));
      prop_cand[chan] = (wake_due && !wake_skip[chan]) || rescale_due;
    end
  end

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      sleeping[chan] = (state_q[chan] == ChSleeping);
    end
  end

  assign prop_port_free = ram_awake && !ram_read && !ram_write_wb && !init_accept && !prop_write;

  msl_sched_prop_issue #(
      .NumChannels(NumChannels)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_i         (prop_cand),
      .sleeping_i     (sleeping),
      .gen_i          (gen_q),
      .next_block_i   (next_block_q),
      .wake_block_i   (pwr_i.wake_block),
      .switch_block_i (rs_i.block),
      .port_free_i    (prop_port_free),
      .read_o         (prop_read),
      .read_chan_o    (prop_sel_chan),
      .rdata_i        (ram_rdata),
      .req_valid_o    (prop_req_valid),
      .req_ready_i    (prop_req_ready),
      .req_o          (prop_req),
      .rescale_valid_o(rescale_valid_o),
      .rescale_ready_i(rescale_ready_i),
      .rescale_o      (rescale_o),
      .rescale_take_o (rescale_take),
      .pick_chan_i    (pick_chan),
      .pick_late_o    (pick_rescaled_late)
  );

  msl_sched_prop u_prop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (prop_req_valid),
      .req_ready_o  (prop_req_ready),
      .req_i        (prop_req),
      .code_length_i(code_length_i),
      .scale_i      (rs_i.scale),
      .rsp_valid_o  (prop_rsp_valid),
      .rsp_o        (prop_rsp)
  );

  // Answers are written as they arrive. One of a channel stopped in the meantime is dropped.
  assign prop_write_wake = prop_rsp_valid && prop_busy_q[prop_rsp.chan]
      && (prop_rsp.gen == gen_q[prop_rsp.chan]) && (state_q[prop_rsp.chan] == ChSleeping);
  assign prop_write_rescale = prop_rsp_valid && prop_busy_q[prop_rsp.chan]
      && (prop_rsp.gen == gen_q[prop_rsp.chan]) && (state_q[prop_rsp.chan] == ChActive);
  assign prop_write = prop_write_wake || prop_write_rescale;

  // Context RAM port: answers of msl_sched_prop, pick read, write-back, Init, propagation read
  assign ram_read = commit_read && !forward_hit;
  assign ram_write_wb = wb_pending_q && ram_awake && !ram_read && !prop_write;
  assign ram_ce = prop_write || ram_read || ram_write_wb || init_accept || prop_read;
  assign ram_we = !(ram_read || prop_read);
  always_comb begin
    if (prop_write) begin
      ram_addr  = prop_rsp.chan;
      ram_wdata = prop_rsp.ctx;
    end else if (ram_read) begin
      ram_addr  = pick_chan;
      ram_wdata = init_ctx;
    end else if (ram_write_wb) begin
      ram_addr  = wb_pending_chan_q;
      ram_wdata = wb_pending_ctx_q;
    end else if (init_accept) begin
      ram_addr  = cmd_q.chan;
      ram_wdata = init_ctx;
    end else begin
      ram_addr  = prop_sel_chan;
      ram_wdata = init_ctx;
    end
  end

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(HalfW),
      .MACRO("fakeram7_64x256")
  ) u_ctx_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr[RamAddrW-1:0]),
      .wdata_i(ram_wdata[HalfW-1:0]),
      .rdata_o(ram_rdata[HalfW-1:0])
  );

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(HalfW),
      .MACRO("fakeram7_64x256")
  ) u_ctx_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr[RamAddrW-1:0]),
      .wdata_i(ram_wdata[ContextW-1:HalfW]),
      .rdata_o(ram_rdata[ContextW-1:HalfW])
  );

  // Channel state updates
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      state_d[chan]           = state_q[chan];
      gen_d[chan]             = gen_q[chan];
      next_block_d[chan]      = next_block_q[chan];
      cause_d[chan]           = cause_q[chan];
      has_epoch_d[chan]       = has_epoch_q[chan];
      outstanding_d[chan]     = outstanding_q[chan];
      refused_d[chan]         = refused_q[chan];
      spacing_refused_d[chan] = spacing_refused_q[chan];
      in_flight_d[chan]       = in_flight_q[chan];
      prefetched_d[chan]      = prefetched_q[chan];
      stopped_d[chan]         = 1'b0;
      woken_d[chan]           = woken_q[chan];
      prop_busy_d[chan]       = prop_busy_q[chan];
      rescaled_d[chan]        = rescaled_q[chan] && rs_i.go;
      loop_told_d[chan]       = loop_told_q[chan] && rs_i.go;

      // Start
      if (init_accept && (cmd_q.chan == chan_t'(chan))) begin
        state_d[chan]           = ChActive;
        gen_d[chan]             = gen_q[chan] + GenW'(1);
        next_block_d[chan]      = cmd_q.start_block;
        has_epoch_d[chan]       = init_has_epoch;
        outstanding_d[chan]     = 1'b0;
        refused_d[chan]         = 1'b0;
        spacing_refused_d[chan] = 1'b0;
        woken_d[chan]           = 1'b0;
        rescaled_d[chan]        = 1'b0;
        loop_told_d[chan]       = 1'b0;
      end
      if (init_refuse && (cmd_q.chan == chan_t'(chan))) begin
        refused_d[chan] = 1'b1;
      end

      // Job register and lane
      if (can_pick && (pick_chan == chan_t'(chan))) begin
        prefetched_d[chan] = 1'b1;
        next_block_d[chan] = next_block_q[chan] + BlockW'(1);
      end
      if (abort && (job_q.chan == chan_t'(chan))) begin
        prefetched_d[chan] = 1'b0;
        next_block_d[chan] = job_q.block;
      end
      if (job_take && (job_q.chan == chan_t'(chan))) begin
        prefetched_d[chan] = 1'b0;
        in_flight_d[chan]  = 1'b1;
      end
      if (wb_accept && (wb_i.chan == chan_t'(chan))) begin
        in_flight_d[chan] = 1'b0;
        has_epoch_d[chan] = wb_i.next_has_epoch;
      end

      // Propagation and rescale
      if (prop_read && (prop_sel_chan == chan_t'(chan))) begin
        prop_busy_d[chan] = 1'b1;
      end
      if (prop_rsp_valid && (prop_rsp.chan == chan_t'(chan))) begin
        prop_busy_d[chan] = 1'b0;
      end
      if (prop_write_wake && (prop_rsp.chan == chan_t'(chan))) begin
        woken_d[chan]      = 1'b1;
        next_block_d[chan] = pwr_i.wake_block;
        has_epoch_d[chan]  = prop_rsp.has_epoch;
      end
      if (prop_write_rescale && (prop_rsp.chan == chan_t'(chan))) begin
        rescaled_d[chan]  = 1'b1;
        has_epoch_d[chan] = prop_rsp.has_epoch;
      end
      if (wake_skip[chan]) begin
        woken_d[chan] = 1'b1;
      end
      if (rescale_take && (rescale_o.chan == chan_t'(chan)) && (rescale_o.gen == gen_q[chan])
          && (state_q[chan] == ChActive)) begin
        loop_told_d[chan] = 1'b1;
      end

      // Records and acknowledgements
      if (ack_accept && (ack_i.chan == chan_t'(chan))) begin
        outstanding_d[chan] = 1'b0;
      end
      if (rec_accept && (rec_i.chan == chan_t'(chan))) begin
        outstanding_d[chan] = 1'b1;
      end
      if (spacing_accept && (spacing_refused_chan_i == chan_t'(chan))) begin
        spacing_refused_d[chan] = 1'b1;
      end

      // Stops, stream break first, then overrun, then host
      if (break_i && (state_q[chan] != ChIdle)) begin
        state_d[chan]   = ChStopping;
        cause_d[chan]   = StopStreamBreak;
        stopped_d[chan] = 1'b1;
      end else if ((state_q[chan] == ChActive) && overrun_q[chan]) begin
        state_d[chan]   = ChStopping;
        cause_d[chan]   = StopOverrun;
        stopped_d[chan] = 1'b1;
      end else if (host_stop && (stop_chan_i == chan_t'(chan))) begin
        state_d[chan] = ChStopping;
        cause_d[chan] = StopHost;
      end else if ((state_q[chan] == ChStopping) && quiet[chan] && !prop_busy_q[chan]) begin
        state_d[chan] = ChIdle;
      end else if (go_sleep[chan]) begin
        state_d[chan] = ChSleeping;
      end else if ((state_q[chan] == ChSleeping) && woken_q[chan] && !pwr_i.sleep) begin
        state_d[chan] = ChActive;
        woken_d[chan] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        state_q[chan]      <= ChIdle;
        gen_q[chan]        <= '0;
        next_block_q[chan] <= '0;
        cause_q[chan]      <= StopNone;
      end
      has_epoch_q       <= '0;
      outstanding_q     <= '0;
      refused_q         <= '0;
      spacing_refused_q <= '0;
      in_flight_q       <= '0;
      prefetched_q      <= '0;
      stopped_q         <= '0;
      woken_q           <= '0;
      prop_busy_q       <= '0;
      rescaled_q        <= '0;
      loop_told_q       <= '0;
      refused_o         <= 1'b0;
    end else begin
      state_q           <= state_d;
      gen_q             <= gen_d;
      next_block_q      <= next_block_d;
      cause_q           <= cause_d;
      has_epoch_q       <= has_epoch_d;
      outstanding_q     <= outstanding_d;
      refused_q         <= refused_d;
      spacing_refused_q <= spacing_refused_d;
      in_flight_q       <= in_flight_d;
      prefetched_q      <= prefetched_d;
      stopped_q         <= stopped_d;
      woken_q           <= woken_d;
      prop_busy_q       <= prop_busy_d;
      rescaled_q        <= rescaled_d;
      loop_told_q       <= loop_told_d;
      refused_o         <= init_refuse;
    end
  end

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

  // Sleep, wake and switch status
  // Prop_done also waits for a channel that is still to go to sleep, such as one started
  // while the others are being propagated.
  always_comb begin
    logic settled;
    logic propagated;
    logic rescaled_all;
    settled      = !cmd_pending_q && !cmd_valid_i && !wb_pending_q && (job_state_q == JobEmpty)
        && (in_flight_q == '0) && (prop_busy_q == '0) && !prop_read;
    propagated = (prop_busy_q == '0);
    rescaled_all = 1'b1;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if ((state_q[chan] != ChIdle) && (state_q[chan] != ChSleeping)) begin
        settled = 1'b0;
      end
      if (((state_q[chan] == ChSleeping) && !woken_q[chan])
          || ((state_q[chan] == ChActive) && sleep_hold[chan])) begin
        propagated = 1'b0;
      end
      if ((state_q[chan] == ChActive) && !switched[chan]) begin
        rescaled_all = 1'b0;
      end
    end
    asleep_o    = settled;
    prop_done_o = propagated;
    rs_done_o   = rs_i.go && rescaled_all;
  end

  // Clock request
  // We run on a gated clock. The request covers every event input, every level input that a
  // flop here samples and that differs from its copy at the last clocked edge, and any work
  // still pending, so that a stopped clock never holds back a change of state. It then stays
  // up for LingerCycles so that the eligibility flops and the pick tree drain before the
  // clock stops.
  block_t               block_seen_q;
  block_t               start_seen_q;
  block_t               wake_seen_q;
  logic                 break_seen_q;
  logic                 propagate_seen_q;
  logic                 armed_seen_q;
  logic                 sleep_seen_q;
  logic                 awake_seen_q;
  logic   [LingerW-1:0] linger_q;
  logic                 clk_events;
  logic                 inputs_moved;
  logic                 work_pending;
  logic                 chan_moving;

  always_comb begin
    chan_moving = 1'b0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (((state_q[chan] == ChStopping) && quiet[chan] && !prop_busy_q[chan])
          || ((state_q[chan] == ChSleeping) && woken_q[chan] && !pwr_i.sleep)) begin
        chan_moving = 1'b1;
      end
    end
  end

  assign clk_events = cmd_valid_i || stop_valid_i || wb_valid_i || rec_valid_i
      || spacing_refused_i || ack_valid_i || break_i;

  assign inputs_moved = (write_block_i != block_seen_q) || (stream_start_block_i != start_seen_q)
      || (stream_break_i != break_seen_q) || (pwr_i.sleep != pwr_sleep_q)
      || (pwr_i.off_block != pwr_off_block_q) || (pwr_i.propagate != propagate_seen_q)
      || (pwr_i.wake_block != wake_seen_q) || (rs_i.go != rs_go_q) || (rs_i.block != rs_block_q)
      || (rs_i.armed != armed_seen_q) || (mem_sleep_i != sleep_seen_q)
      || (awake_i != awake_seen_q);

  assign work_pending = (job_state_q != JobEmpty) || (settle_q != '0) || cmd_pending_q
      || wb_pending_q || (prop_busy_q != '0) || (prop_cand != '0) || (wake_skip != '0)
      || prop_req_valid || prop_rsp_valid || rescale_valid_o || (eligible_q != '0)
      || (overrun_q != '0) || (recent_start_q != '0) || (stopped_q != '0) || refused_o
      || (go_sleep != '0) || chan_moving || (!mem_sleep_i && !awake_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_seen_q     <= '0;
      start_seen_q     <= '0;
      wake_seen_q      <= '0;
      break_seen_q     <= 1'b0;
      propagate_seen_q <= 1'b0;
      armed_seen_q     <= 1'b0;
      sleep_seen_q     <= 1'b0;
      awake_seen_q     <= 1'b1;
      linger_q         <= LingerW'(LingerCycles);
    end else begin
      block_seen_q     <= write_block_i;
      start_seen_q     <= stream_start_block_i;
      wake_seen_q      <= pwr_i.wake_block;
      break_seen_q     <= stream_break_i;
      propagate_seen_q <= pwr_i.propagate;
      armed_seen_q     <= rs_i.armed;
      sleep_seen_q     <= mem_sleep_i;
      awake_seen_q     <= awake_i;
      if (clk_events || inputs_moved || work_pending) begin
        linger_q <= LingerW'(LingerCycles);
      end else if (linger_q != '0) begin
        linger_q <= linger_q - LingerW'(1);
      end
    end
  end

  assign clk_req_o = clk_events || inputs_moved || work_pending || (linger_q != '0);

  // Assertions
  `MSL_ASSERT_HANDSHAKE(JobHandshake, job_valid_o, job_ready_i, job_o, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(CmdHandshake, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `MSL_ASSERT(PickOnlyActive, can_pick |-> (state_q[pick_chan] == ChActive), clk_i, rst_ni)
  `MSL_ASSERT(NeverPickStopping, can_pick |-> (state_d[pick_chan] != ChStopping), clk_i, rst_ni)
  `MSL_ASSERT(OneJobPerChannel, job_take |-> !in_flight_q[job_q.chan], clk_i, rst_ni)
  `MSL_ASSERT(NoDoubleCommit, can_pick |-> !prefetched_q[pick_chan], clk_i, rst_ni)
  `MSL_ASSERT(WriteBufferDrained, wb_accept |-> !wb_pending_q || ram_write_wb, clk_i, rst_ni)
  `MSL_ASSERT(
      CurrentWriteBack,
      wb_valid_i && (state_q[wb_i.chan] != ChIdle) && (wb_i.gen == gen_q[wb_i.chan]) |-> in_flight_q[wb_i.chan],
      clk_i, rst_ni)
  `MSL_ASSERT_ONEHOT0(RamPortOnce, {init_accept, ram_read, ram_write_wb, prop_write, prop_read},
                      clk_i, rst_ni)
  `MSL_ASSERT(RamAwake, ram_ce |-> ram_awake, clk_i, rst_ni)
  `MSL_ASSERT(PropAnswerExpected, prop_rsp_valid |-> prop_busy_q[prop_rsp.chan], clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(JobValidKnown, job_valid_o, clk_i, rst_ni)
  `MSL_ASSERT(PickAgeReady, pick_valid |-> (pick_age != '0) && (pick_age <= AgeW'(ReadyLimit)),
              clk_i, rst_ni)

  // Pick, context reads and the job register, also proved in formal/sched
  `MSL_ASSERT(PickStaysActive, can_pick |-> (state_d[pick_chan] == ChActive), clk_i, rst_ni)
  `MSL_ASSERT(ReadOnlyActive,
              ram_read |-> (state_q[pick_chan] == ChActive) && (state_d[pick_chan] == ChActive),
              clk_i, rst_ni)
  `MSL_ASSERT(
      WaitOnlyActive,
      wait_done && wait_ok |-> (state_q[job_q.chan] == ChActive) && (state_d[job_q.chan] == ChActive),
      clk_i, rst_ni)
  `MSL_ASSERT(JobOwner,
              prefetched_q == ((job_state_q == JobEmpty) ? '0 : (NumChannels'(1) << job_q.chan)),
              clk_i, rst_ni)
  `MSL_ASSERT(
      JobCurrent,
      (job_state_q != JobEmpty) |-> (state_q[job_q.chan] != ChIdle) && (job_q.gen == gen_q[job_q.chan]) && (job_q.block + BlockW'(1) == next_block_q[job_q.chan]),
      clk_i, rst_ni)
  `MSL_ASSERT(JobWaitsForLane,
              (job_state_q != JobEmpty) |-> ((job_state_q == JobWait) == in_flight_q[job_q.chan]),
              clk_i, rst_ni)
  `MSL_ASSERT(SettleBound, settle_q <= SettleW'(SettleCycles), clk_i, rst_ni)

  `MSL_ASSERT(NeverPickSleeping, can_pick |-> (state_q[pick_chan] != ChSleeping), clk_i, rst_ni)
  `MSL_ASSERT(NeverPickHeld, can_pick |-> !sleep_hold[pick_chan] && !rescale_hold[pick_chan],
              clk_i, rst_ni)
  `MSL_ASSERT(RescaleAged, can_pick |-> !pick_rescaled_late, clk_i, rst_ni)
  `MSL_ASSERT(
      PropReadOnlyParked,
      prop_read |-> ((state_q[prop_sel_chan] == ChSleeping) && pwr_i.propagate) || ((state_q[prop_sel_chan] == ChActive) && rescale_hold[prop_sel_chan] && quiet[prop_sel_chan]),
      clk_i, rst_ni)

  for (genvar chan = 0; chan < NumChannels; chan++) begin : gen_chan_checks
    `MSL_ASSERT(SleepingNotInLane,
                (state_q[chan] == ChSleeping) |-> !in_flight_q[chan] && !prefetched_q[chan], clk_i,
                rst_ni)
    `MSL_ASSERT(InFlightNotIdle, in_flight_q[chan] |-> (state_q[chan] != ChIdle), clk_i, rst_ni)
    `MSL_ASSERT(IdleNotBusy, (state_q[chan] == ChIdle) |-> !prop_busy_q[chan], clk_i, rst_ni)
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
      shadow_q[cmd_q.chan] <= init_ctx;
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
        assert (((state_q[prop_sel_chan] == ChSleeping) && pwr_i.propagate)
            || ((state_q[prop_sel_chan] == ChActive) && rescale_hold[prop_sel_chan]
            && quiet[prop_sel_chan]));
      end
      if (ram_read) begin
        assert (state_q[pick_chan] == ChActive);
        assert (state_d[pick_chan] == ChActive);
      end
      if (wait_done && wait_ok) begin
        assert (state_q[job_q.chan] == ChActive);
        assert (state_d[job_q.chan] == ChActive);
      end
      if (job_take) begin
        assert (!in_flight_q[job_q.chan]);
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
      assert (prefetched_q == ((job_state_q == JobEmpty) ? '0 : (NumChannels'(1) << job_q.chan)));
      assert (settle_q <= SettleW'(SettleCycles));
      if (job_state_q != JobEmpty) begin
        assert (32'(job_q.chan) < NumChannels);
        assert (state_q[job_q.chan] != ChIdle);
        assert (job_q.gen == gen_q[job_q.chan]);
        assert (job_q.block + BlockW'(1) == next_block_q[job_q.chan]);
        assert ((job_state_q == JobWait) == in_flight_q[job_q.chan]);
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
