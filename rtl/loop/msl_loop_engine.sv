// Loop engine: mailboxes, round-robin grant, tracking loops, rate table and channel starts
//
// Every lane record is parked in its channel's mailbox and flagged pending. The round-robin
// arbiter grants one pending channel at most per slot of GrantInterval cycles into a pipeline
// that reads the mailbox and the channel's loop state, runs the closed-loop datapath, and then
// writes the rate table and the state back and sends the record out. Open-loop channels only apply
// armed host updates. Host starts become Init commands with their NCO increments.
`include "msl_assert.svh"

module msl_loop_engine
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               mem_sleep_i,
    input  logic             [           31:0] rate_k_i,
    input  logic             [           31:0] rs_rate_k_i,
    input  rs_scale_t                          rs_scale_i,
    input  logic                               rs_commit_i,
    input  rescale_write_t                     rescale_i,
    output logic                               rescale_ready_o,
    input  host_loop_t                         host_i,
    output logic                               start_ready_o,
    input  logic                               rec_valid_i,
    input  epoch_rec_t                         rec_i,
    input  chan_status_t     [NumChannels-1:0] status_i,
    output sched_cmd_write_t                   cmd_o,
    input  logic                               cmd_ready_i,
    output epoch_ack_write_t                   ack_o,
    input  chan_t                              rate_rd_chan_i,
    output rates_t                             rate_rd_data_o,
    output loop_out_write_t                    out_o,
    input  logic                               reg_req_valid_i,
    input  unit_reg_req_t                      reg_req_i,
    output logic                               reg_rsp_valid_o,
    output unit_reg_rsp_t                      reg_rsp_o,
    input  logic                               bit_sync_valid_i,
    input  bit_sync_t                          bit_sync_i,
    output logic                               loss_of_lock_o,
    output logic                               busy_o
);

  localparam int unsigned IndexW = $clog2(NumChannels);
`ifdef FORMAL
  // The proof stands the datapath in with a shorter delay, since no property depends on its length
  localparam int unsigned PipeLatency = 4;
`else
  localparam int unsigned PipeLatency = msl_loop_pkg::DatapathLatency;
`endif

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumChannels-1:0] mask_t;

  // Intake, mailboxes and grant
  logic       rec_current;
  logic       intake_valid;
  index_t     intake_index;
  mask_t      pending;
  mask_t      busy;
  logic       grant_valid;
  index_t     grant_index;
  logic       read_valid;
  logic       read_issue;
  index_t     read_index;
  logic       data_valid;
  index_t     data_index;
  epoch_rec_t data_rec;
  logic       loop_valid;
  index_t     loop_index;

  msl_loop_intake #(
      .NumChannels(NumChannels)
  ) u_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mem_sleep_i   (mem_sleep_i),
      .rec_valid_i   (rec_valid_i),
      .rec_i         (rec_i),
      .status_i      (status_i),
      .done_valid_i  (loop_valid),
      .done_index_i  (loop_index),
      .rec_current_o (rec_current),
      .intake_valid_o(intake_valid),
      .intake_index_o(intake_index),
      .pending_o     (pending),
      .busy_o        (busy),
      .grant_valid_o (grant_valid),
      .grant_index_o (grant_index),
      .read_valid_o  (read_valid),
      .read_issue_o  (read_issue),
      .read_index_o  (read_index),
      .data_valid_o  (data_valid),
      .data_index_o  (data_index),
      .data_rec_o    (data_rec)
  );

  // Loop state
  loop_state_t             data_state;
  logic                    state_write;
  loop_state_t             write_state;
  logic                    init_write;
  index_t                  init_index;
  rates_t                  init_rates;
  logic signed [FreqW-1:0] init_doppler;
  logic                    init_pending;
  index_t                  init_pending_index;

  msl_loop_state #(
      .NumChannels(NumChannels)
  ) u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mem_sleep_i   (mem_sleep_i),
      .read_i        (read_issue),
      .read_index_i  (read_index),
      .read_state_o  (data_state),
      .write_i       (state_write),
      .write_index_i (loop_index),
      .write_state_i (write_state),
      .init_i        (init_write),
      .init_index_i  (init_index),
      .init_doppler_i(init_doppler),
      .init_pending_o(init_pending),
      .init_index_o  (init_pending_index)
  );

  // Registers
  profile_t    [NumProfiles-1:0] profiles;
  logic signed [      FreqW-1:0] if_freq;
  logic        [      FreqW-1:0] code_nominal;
  mask_t                         lol_set;
  mask_t                         lol_clear;

  always_comb begin
    lol_clear = '0;
    if (init_write) begin
      lol_clear[init_index] = 1'b1;
    end
  end

`ifndef FORMAL
  msl_loop_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (reg_req_valid_i),
      .req_i         (reg_req_i),
      .rsp_valid_o   (reg_rsp_valid_o),
      .rsp_o         (reg_rsp_o),
      .profiles_o    (profiles),
      .if_freq_o     (if_freq),
      .code_nominal_o(code_nominal),
      .lol_set_i     (lol_set),
      .lol_clear_i   (lol_clear)
  );
`else
  // Registers only feed the datapath, which the proof leaves out
  assign reg_rsp_valid_o = 1'b0;
  assign reg_rsp_o       = '0;
  assign profiles        = '0;
  assign if_freq         = '0;
  assign code_nominal    = '0;
`endif

  // Data stage
  loop_in_t    data_work;
  logic        data_open;
  loop_flags_t data_flags;
  sync_arm_t   data_sync;
  mask_t       switched;

  always_comb begin
    data_work                       = '0;
    data_work.rec                   = data_rec;
    data_work.open                  = data_open;
    data_work.state                 = data_state;
    data_work.flags                 = data_flags;
    data_work.sync                  = data_sync;
    data_work.settings.profile      = profiles[data_rec.cfg.profile];
    data_work.settings.if_freq      = if_freq;
    data_work.settings.code_nominal = code_nominal;
    data_work.settings.rate_k       = switched[data_index] ? rs_rate_k_i : rate_k_i;
  end

  // Datapath
  // The engine tracks the channel of every datapath stage itself, so the busy flags and the
  // formal proof never depend on the arithmetic.
  logic                           datapath_valid;
  loop_result_t                   datapath_work;
  loop_late_t                     datapath_late;
  logic         [PipeLatency-1:0] track_valid_q;
  index_t       [PipeLatency-1:0] track_index_q;
  index_t                         datapath_index;
  logic                           rate_valid;
  logic                           rate_ready;
  rate_op_t                       rate_op;
  logic                           rate_done;
  rate_result_t                   rate_result;

`ifndef FORMAL
  msl_loop_datapath u_datapath (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sleep_i     (mem_sleep_i),
      .valid_i     (data_valid),
      .work_i      (data_work),
      .valid_o     (datapath_valid),
      .work_o      (datapath_work),
      .late_o      (datapath_late),
      .rate_valid_i(rate_valid),
      .rate_ready_o(rate_ready),
      .rate_i      (rate_op),
      .rate_valid_o(rate_done),
      .rate_o      (rate_result)
  );
`else
  // The proof only needs the channel of each stage, which the engine tracks below. Start and
  // rescale operations come back after the multiplier's latency with their owner and no data.
  logic        [RateMulLatency-1:0] f_rate_valid_q;
  rate_owner_e [RateMulLatency-1:0] f_rate_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_rate_valid_q <= '0;
      f_rate_owner_q <= '{default: RateForStart};
    end else begin
      f_rate_valid_q <= {f_rate_valid_q[RateMulLatency-2:0], rate_valid && rate_ready};
      f_rate_owner_q <= {f_rate_owner_q[RateMulLatency-2:0], rate_op.owner};
    end
  end

  assign datapath_valid = track_valid_q[PipeLatency-1];
  assign rate_ready     = 1'b1;
  assign rate_done      = f_rate_valid_q[RateMulLatency-1];
  assign rate_result    = '{owner: f_rate_owner_q[RateMulLatency-1], inc: '0};

  always_comb begin
    datapath_work                 = '0;
    datapath_late                 = '0;
    datapath_late.record.rec.chan = chan_t'(loop_index);
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
      track_index_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[PipeLatency-2:0], data_valid};
      track_index_q <= {track_index_q[PipeLatency-2:0], data_index};
    end
  end

  assign datapath_index = track_index_q[PipeLatency-1];

  // Loop stage, rate table and record out
  logic   table_write;
  logic   start_clear;
  index_t start_index;
  logic   rescale_write;
  index_t rescale_index;
  rates_t rescale_rates;
  logic   entry_read;
  index_t entry_index;
  rates_t entry_rates;
  logic   chan_busy;

  msl_loop_update #(
      .NumChannels(NumChannels)
  ) u_update (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mem_sleep_i      (mem_sleep_i),
      .read_valid_i     (read_valid),
      .read_index_i     (read_index),
      .late_valid_i     (track_valid_q[PipeLatency-1-RatesReadLead]),
      .late_index_i     (track_index_q[PipeLatency-1-RatesReadLead]),
      .datapath_valid_i (track_valid_q[PipeLatency-1]),
      .datapath_index_i (datapath_index),
      .datapath_work_i  (datapath_work),
      .datapath_late_i  (datapath_late),
      .ol_valid_i       (host_i.ol_valid),
      .ol_i             (host_i.ol),
      .open_loop_valid_i(host_i.open_loop_valid),
      .open_loop_chan_i (host_i.open_loop_chan),
      .open_loop_i      (host_i.open_loop),
      .bit_sync_valid_i (bit_sync_valid_i),
      .bit_sync_i       (bit_sync_i),
      .status_i         (status_i),
      .start_clear_i    (start_clear),
      .start_index_i    (start_index),
      .init_write_i     (init_write),
      .init_index_i     (init_index),
      .init_rates_i     (init_rates),
      .rescale_write_i  (rescale_write),
      .rescale_index_i  (rescale_index),
      .rescale_rates_i  (rescale_rates),
      .data_index_i     (data_index),
      .data_open_o      (data_open),
      .data_flags_o     (data_flags),
      .data_sync_o      (data_sync),
      .entry_read_i     (entry_read),
      .entry_index_i    (entry_index),
      .entry_rates_o    (entry_rates),
      .rate_rd_chan_i   (rate_rd_chan_i),
      .rate_rd_data_o   (rate_rd_data_o),
      .loop_valid_o     (loop_valid),
      .loop_index_o     (loop_index),
      .table_write_o    (table_write),
      .state_write_o    (state_write),
      .state_o          (write_state),
      .lol_set_o        (lol_set),
      .loss_of_lock_o   (loss_of_lock_o),
      .out_valid_o      (out_o.valid),
      .out_o            (out_o.out),
      .ack_valid_o      (ack_o.valid),
      .ack_o            (ack_o.ack),
      .busy_o           (chan_busy)
  );

  // Starts and rescales
  logic start_busy;

  msl_loop_start #(
      .NumChannels(NumChannels)
  ) u_start (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rate_k_i       (rate_k_i),
      .rs_rate_k_i    (rs_rate_k_i),
      .rs_scale_i     (rs_scale_i),
      .rs_commit_i    (rs_commit_i),
      .rescale_valid_i(rescale_i.valid),
      .rescale_ready_o(rescale_ready_o),
      .rescale_i      (rescale_i.req),
      .start_valid_i  (host_i.start_valid),
      .start_ready_o  (start_ready_o),
      .start_i        (host_i.start),
      .status_i       (status_i),
      .pending_i      (pending),
      .busy_i         (busy),
      .intake_valid_i (intake_valid),
      .intake_index_i (intake_index),
      .init_pending_i (init_pending),
      .if_freq_i      (if_freq),
      .table_write_i  (table_write),
      .table_index_i  (loop_index),
      .entry_read_o   (entry_read),
      .entry_index_o  (entry_index),
      .entry_rates_i  (entry_rates),
      .start_clear_o  (start_clear),
      .start_index_o  (start_index),
      .switched_o     (switched),
      .init_write_o   (init_write),
      .init_index_o   (init_index),
      .init_rates_o   (init_rates),
      .init_doppler_o (init_doppler),
      .rescale_write_o(rescale_write),
      .rescale_index_o(rescale_index),
      .rescale_rates_o(rescale_rates),
      .cmd_valid_o    (cmd_o.valid),
      .cmd_ready_i    (cmd_ready_i),
      .cmd_o          (cmd_o.cmd),
      .rate_valid_o   (rate_valid),
      .rate_ready_i   (rate_ready),
      .rate_o         (rate_op),
      .rate_valid_i   (rate_done),
      .rate_i         (rate_result),
      .busy_o         (start_busy)
  );

  // Work inside the engine
  // Every strobe the engine sends is a register that clears on the next edge, so the clock must
  // run in a cycle in which one is high.
  assign busy_o = intake_valid || (pending != '0) || (busy != '0) || out_o.valid
      || loss_of_lock_o || start_busy || init_pending || reg_rsp_valid_o || chan_busy;

  // Reserved
  logic unused_inputs;

  assign unused_inputs = ^{datapath_valid, grant_valid, grant_index};

  // Assertions
  `MSL_ASSERT(LoopHoldsBusy, loop_valid |-> busy[loop_index], clk_i, rst_ni)
  `MSL_ASSERT(DatapathHoldsBusy, track_valid_q[PipeLatency-1] |-> busy[datapath_index], clk_i,
              rst_ni)
  `MSL_ASSERT(DatapathAligned, datapath_valid == track_valid_q[PipeLatency-1], clk_i, rst_ni)
  `MSL_ASSERT(InitBeforeGrant, !(grant_valid && init_pending && grant_index == init_pending_index),
              clk_i, rst_ni)
  `MSL_ASSERT(TableWritesApart, !(init_write && table_write && init_index == loop_index), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // A bit-sync report for epoch n must come before record n+2 of its channel reaches the intake
  logic   [NumChannels-1:0]                  seen_q;
  logic   [NumChannels-1:0][EpochCountW-1:0] seen_epoch_q;
  logic   [EpochCountW-1:0]                  sync_lead;
  index_t                                    rec_index;
  index_t                                    sync_index;
  logic                                      sync_current;

  assign rec_index    = rec_i.chan[IndexW-1:0];
  assign sync_index   = bit_sync_i.chan[IndexW-1:0];
  assign sync_current = bit_sync_valid_i && (bit_sync_i.gen == status_i[sync_index].gen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write && (init_index == index_t'(c))) begin
          seen_q[c] <= 1'b0;
        end else if (rec_current && (rec_index == index_t'(c))) begin
          seen_q[c]       <= 1'b1;
          seen_epoch_q[c] <= rec_i.epoch;
        end
      end
    end
  end

  assign sync_lead = seen_epoch_q[sync_index] - bit_sync_i.epoch;

  `MSL_ASSERT(
      BitSyncInTime,
      sync_current && seen_q[sync_index] |-> sync_lead == '0 || sync_lead == EpochCountW'(1),
      clk_i, rst_ni)
`endif

  // Pipeline occupancy
  // These checks run as concurrent assertions in simulation and as immediate ones in the proof.
  // The grant bound is checked in msl_loop_arbiter.
`ifndef SYNTHESIS
  `define MSL_LOOP_ENGINE_CHECKS
`endif
`ifdef FORMAL
  `define MSL_LOOP_ENGINE_CHECKS
`endif

`ifdef MSL_LOOP_ENGINE_CHECKS
  mask_t check_in_datapath;
  mask_t check_in_flight;
  logic  check_stages_apart;

  always_comb begin
    check_in_datapath  = '0;
    check_stages_apart = 1'b1;
    for (int i = 0; i < PipeLatency; i++) begin
      if (track_valid_q[i]) begin
        if (check_in_datapath[track_index_q[i]]) begin
          check_stages_apart = 1'b0;
        end
        check_in_datapath[track_index_q[i]] = 1'b1;
      end
    end
    check_in_flight = check_in_datapath;
    if (read_valid) begin
      check_stages_apart          = check_stages_apart && !check_in_flight[read_index];
      check_in_flight[read_index] = 1'b1;
    end
    if (data_valid) begin
      check_stages_apart          = check_stages_apart && !check_in_flight[data_index];
      check_in_flight[data_index] = 1'b1;
    end
    if (loop_valid) begin
      check_stages_apart          = check_stages_apart && !check_in_flight[loop_index];
      check_in_flight[loop_index] = 1'b1;
    end
  end
`endif
  `undef MSL_LOOP_ENGINE_CHECKS

`ifndef SYNTHESIS
  `MSL_ASSERT(BusyMatchesPipeline, busy == check_in_flight, clk_i, rst_ni)
  `MSL_ASSERT(OneRecordInFlight, check_stages_apart, clk_i, rst_ni)
`endif

`ifdef FORMAL
  logic f_past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!f_past_valid_q) begin
      assume (!rst_ni);
    end
    if (rec_valid_i) begin
      assume (32'(rec_i.chan) < NumChannels);
    end
    if (rec_current) begin
      assume (!pending[rec_i.chan[IndexW-1:0]] && !busy[rec_i.chan[IndexW-1:0]]
              && !(intake_valid && intake_index == rec_i.chan[IndexW-1:0]));
      assume (status_i[rec_i.chan[IndexW-1:0]].state != ChIdle);
    end
    // A channel becomes idle only once its last record has been acknowledged
    for (int c = 0; c < NumChannels; c++) begin
      if (status_i[c].state == ChIdle) begin
        assume (!pending[c] && !busy[c] && !(intake_valid && intake_index == index_t'(c)));
      end
    end
    if (host_i.ol_valid) begin
      assume (32'(host_i.ol.chan) < NumChannels);
    end
    if (host_i.start_valid) begin
      assume (32'(host_i.start.chan) < NumChannels);
    end
    if (rst_ni && f_past_valid_q) begin
      for (int c = 0; c < NumChannels; c++) begin
        assert (!(pending[c] && busy[c]));
      end
      assert (busy == check_in_flight);
      assert (check_stages_apart);
      if (grant_valid) begin
        assert (!busy[grant_index]);
        assert (!(init_pending && grant_index == init_pending_index));
      end
    end
  end
`endif

endmodule
