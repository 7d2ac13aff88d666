// Commit stage and job register of the scheduler.
// The tree's winner is checked once more against the live channel flops and committed to the
// job register, which then takes the context from the context RAM, from the write-back buffer
// or, for the channel in the lane, from its write-back. Every commit also reads the channel's
// settings from the host's window RAM, and the job is shown to the lane once both are in.
`include "msl_assert.svh"

module msl_sched_job
  import msl_pkg::*;
  import msl_sched_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             pick_valid_i,
    input  chan_t                            pick_chan_i,
    input  logic           [NumChannels-1:0] eligible_i,
    input  logic           [NumChannels-1:0] overrun_i,
    input  logic           [NumChannels-1:0] held_i,
    input  logic                             hold_edge_i,
    input  logic                             pick_rescaled_late_i,
    input  chan_state_e                      state_i             [NumChannels],
    input  gen_t                             gen_i               [NumChannels],
    input  block_t                           next_block_i        [NumChannels],
    input  logic           [NumChannels-1:0] prefetched_i,
    input  logic           [NumChannels-1:0] in_flight_i,
    input  logic           [NumChannels-1:0] has_epoch_i,
    input  logic           [NumChannels-1:0] outstanding_i,
    input  logic                             break_i,
    input  logic                             stop_valid_i,
    input  chan_t                            stop_chan_i,
    input  logic                             wb_valid_i,
    input  chan_t                            wb_chan_i,
    input  logic                             wb_next_has_epoch_i,
    input  context_t                         wb_ctx_i,
    input  logic                             wb_accept_i,
    input  logic                             rec_accept_i,
    input  chan_t                            rec_chan_i,
    input  logic                             init_accept_i,
    input  chan_t                            init_chan_i,
    input  logic                             ram_awake_i,
    input  logic                             prop_write_i,
    input  logic                             wb_pending_i,
    input  chan_t                            wb_pending_chan_i,
    input  context_t                         wb_pending_ctx_i,
    input  context_t                         ram_rdata_i,
    output chan_t                            rate_rd_chan_o,
    input  rates_t                           rate_rd_data_i,
    output logic                             set_rd_valid_o,
    output chan_t                            set_rd_chan_o,
    input  chan_settings_t                   set_rd_data_i,
    output logic                             job_valid_o,
    input  logic                             job_ready_i,
    output lane_job_t                        job_o,
    output logic                             can_pick_o,
    output logic                             commit_read_o,
    output logic                             forward_hit_o,
    output logic                             wait_done_o,
    output logic                             wait_ok_o,
    output logic                             abort_o,
    output logic                             job_take_o,
    output logic                             job_busy_o,
    output logic                             job_waiting_o,
    output chan_t                            job_chan_o,
    output gen_t                             job_gen_o,
    output block_t                           job_block_o,
    output logic                             work_pending_o
);

  localparam int unsigned SettleCycles = 8;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  job_state_e                    job_state_q;
  lane_job_t                     job_q;
  track_pend_t                   job_pend_q;
  logic                          job_boundary_q;
  logic        [    SettleW-1:0] settle_q;
  logic                          settings_rd_q;
  chan_t                         settings_chan_q;
  logic                          settings_in_q;
  logic                          settings_ok_q;
  logic                          can_pick;
  logic                          commit_wait;
  logic                          job_take;
  logic                          wait_done;
  logic                          wait_ok;
  logic                          abort;
  logic                          forward_hit;

  // Starts the tree has not yet seen
  // A channel stopped and started again while its old entry is still in the tree would win
  // with the age of its old block, so we skip a winner started within the tree latency.
  logic        [PickLatency-1:0] recent_start_q;
  chan_t                         recent_chan_q   [PickLatency];
  logic                          pick_restarted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_start_q <= '0;
      for (int stage = 0; stage < PickLatency; stage++) begin
        recent_chan_q[stage] <= '0;
      end
    end else begin
      recent_start_q   <= {recent_start_q[PickLatency-2:0], init_accept_i};
      recent_chan_q[0] <= init_chan_i;
      for (int stage = 1; stage < PickLatency; stage++) begin
        recent_chan_q[stage] <= recent_chan_q[stage-1];
      end
    end
  end

  always_comb begin
    pick_restarted = 1'b0;
    for (int stage = 0; stage < PickLatency; stage++) begin
      if (recent_start_q[stage] && (recent_chan_q[stage] == pick_chan_i)) begin
        pick_restarted = 1'b1;
      end
    end
  end

  // Live check of the tree's winner
  logic pick_live;

  always_comb begin
    logic outstanding_now;
    outstanding_now = outstanding_i[pick_chan_i] || (rec_accept_i && (rec_chan_i == pick_chan_i));
    pick_live = pick_valid_i && eligible_i[pick_chan_i] && !overrun_i[pick_chan_i]
        && (state_i[pick_chan_i] == ChActive) && !prefetched_i[pick_chan_i] && !pick_restarted
        && !break_i && !(stop_valid_i && (stop_chan_i == pick_chan_i))
        && !held_i[pick_chan_i] && !hold_edge_i && !pick_rescaled_late_i;
    if (in_flight_i[pick_chan_i]) begin
      // A write-back in this cycle would be missed by the wait state
      pick_live = pick_live && !(wb_valid_i && (wb_chan_i == pick_chan_i));
    end else begin
      pick_live = pick_live && !(has_epoch_i[pick_chan_i] && outstanding_now);
    end
  end

  assign can_pick    = (job_state_q == JobEmpty) && (settle_q == '0) && pick_live && ram_awake_i
      && !prop_write_i;
  assign commit_wait = can_pick && in_flight_i[pick_chan_i];
  assign forward_hit = wb_pending_i && (wb_pending_chan_i == pick_chan_i);

  // Write-back of the channel we are waiting for
  always_comb begin
    logic  outstanding_now;
    chan_t chan;
    chan = job_q.chan;
    outstanding_now = outstanding_i[chan] || (rec_accept_i && (rec_chan_i == chan));
    wait_done = (job_state_q == JobWait) && wb_accept_i && (wb_chan_i == chan);
    wait_ok = (state_i[chan] == ChActive) && !overrun_i[chan] && !break_i
        && !(stop_valid_i && (stop_chan_i == chan)) && !(wb_next_has_epoch_i && outstanding_now);
  end

  assign abort          = wait_done && !wait_ok;
  assign job_take       = job_valid_o && job_ready_i;
  assign rate_rd_chan_o = (job_state_q == JobWait) ? job_q.chan : pick_chan_i;

  // Settings read
  // The host's window RAM serves our read in the cycle after the commit, ahead of any host
  // access, and its data come one cycle later. This holds for a forwarded or waiting job too,
  // so a setting written before the commit always reaches the lane.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_rd_q   <= 1'b0;
      settings_chan_q <= '0;
      settings_in_q   <= 1'b0;
    end else begin
      settings_rd_q <= can_pick;
      settings_in_q <= settings_rd_q;
      if (can_pick) begin
        settings_chan_q <= pick_chan_i;
      end
    end
  end

  assign set_rd_valid_o = settings_rd_q;
  assign set_rd_chan_o  = settings_chan_q;

  // Job register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q    <= JobEmpty;
      job_q          <= '0;
      job_pend_q     <= '0;
      job_boundary_q <= 1'b0;
      settle_q       <= '0;
      settings_ok_q  <= 1'b0;
    end else begin
      if (job_take || abort) begin
        settle_q <= SettleW'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SettleW'(1);
      end

      if (can_pick) begin
        settings_ok_q <= 1'b0;
      end else if (settings_in_q) begin
        job_q.cfg_host <= set_rd_data_i.cfg;
        job_pend_q     <= set_rd_data_i.pend;
        job_q.code_cfg <= set_rd_data_i.code_cfg;
        settings_ok_q  <= 1'b1;
      end

      unique case (job_state_q)
        JobEmpty: begin
          if (can_pick) begin
            job_q.chan     <= pick_chan_i;
            job_q.gen      <= gen_i[pick_chan_i];
            job_q.block    <= next_block_i[pick_chan_i];
            job_boundary_q <= has_epoch_i[pick_chan_i];
            job_q.rates    <= rate_rd_data_i;
            if (commit_wait) begin
              job_state_q <= JobWait;
            end else if (forward_hit) begin
              job_q.ctx   <= wb_pending_ctx_i;
              job_state_q <= JobFull;
            end else begin
              job_state_q <= JobRead;
            end
          end
        end
        JobRead: begin
          job_q.ctx   <= ram_rdata_i;
          job_state_q <= JobFull;
        end
        JobWait: begin
          if (wait_done) begin
            if (wait_ok) begin
              job_q.ctx      <= wb_ctx_i;
              job_boundary_q <= wb_next_has_epoch_i;
              job_q.rates    <= rate_rd_data_i;
              job_state_q    <= JobFull;
            end else begin
              job_state_q <= JobEmpty;
            end
          end
        end
        default: begin
          if (job_take) begin
            job_state_q <= JobEmpty;
          end
        end
      endcase
    end
  end

  assign job_valid_o = (job_state_q == JobFull) && settings_ok_q;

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

  assign can_pick_o = can_pick;
  assign commit_read_o = can_pick && !in_flight_i[pick_chan_i];
  assign forward_hit_o = forward_hit;
  assign wait_done_o = wait_done;
  assign wait_ok_o = wait_ok;
  assign abort_o = abort;
  assign job_take_o = job_take;
  assign job_busy_o = (job_state_q != JobEmpty);
  assign job_waiting_o = (job_state_q == JobWait);
  assign job_chan_o = job_q.chan;
  assign job_gen_o = job_q.gen;
  assign job_block_o = job_q.block;
  assign work_pending_o = (job_state_q != JobEmpty) || (settle_q != '0) || (recent_start_q != '0)
      || settings_rd_q || settings_in_q;

  `MSL_ASSERT_HANDSHAKE(JobHandshake, job_valid_o, job_ready_i, job_o, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(JobValidKnown, job_valid_o, clk_i, rst_ni)
  `MSL_ASSERT(SettleBound, settle_q <= SettleW'(SettleCycles), clk_i, rst_ni)
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (settle_q <= SettleW'(SettleCycles));
    end
  end
`endif

  `MSL_ASSERT(SettingsBeforeCommit, settings_rd_q || settings_in_q |-> !can_pick, clk_i, rst_ni)

endmodule
