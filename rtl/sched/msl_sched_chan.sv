// Channel state of the scheduler.
// Every channel's state, generation, next block and flags are kept in flops here, and each
// cycle the events of the other stages are applied to them. Events that carry a generation are
// checked against the channel's own first, and stops are ranked stream break, overrun, host.
`include "msl_assert.svh"

module msl_sched_chan
  import msl_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          break_i,
    input  logic                          sleep_i,
    input  logic                          go_i,
    input  block_t                        wake_block_i,
    input  logic                          stop_valid_i,
    input  chan_t                         stop_chan_i,
    input  logic                          wb_valid_i,
    input  chan_t                         wb_chan_i,
    input  gen_t                          wb_gen_i,
    input  logic                          wb_next_has_epoch_i,
    input  logic                          rec_valid_i,
    input  chan_t                         rec_chan_i,
    input  gen_t                          rec_gen_i,
    input  logic                          ack_valid_i,
    input  chan_t                         ack_chan_i,
    input  gen_t                          ack_gen_i,
    input  logic                          spacing_refused_i,
    input  chan_t                         spacing_chan_i,
    input  logic                          init_accept_i,
    input  logic                          init_refuse_i,
    input  chan_t                         init_chan_i,
    input  block_t                        init_block_i,
    input  logic                          init_has_epoch_i,
    input  logic                          commit_i,
    input  chan_t                         pick_chan_i,
    input  logic                          abort_i,
    input  logic                          job_take_i,
    input  chan_t                         job_chan_i,
    input  block_t                        job_block_i,
    input  logic                          prop_read_i,
    input  chan_t                         prop_sel_chan_i,
    input  logic                          prop_rsp_valid_i,
    input  chan_t                         prop_rsp_chan_i,
    input  logic                          prop_rsp_has_epoch_i,
    input  logic                          prop_write_wake_i,
    input  logic                          prop_write_rescale_i,
    input  logic        [NumChannels-1:0] wake_skip_i,
    input  logic                          rescale_take_i,
    input  chan_t                         rescale_chan_i,
    input  gen_t                          rescale_gen_i,
    input  logic        [NumChannels-1:0] overrun_i,
    input  logic        [NumChannels-1:0] quiet_i,
    input  logic        [NumChannels-1:0] go_sleep_i,
    output logic                          wb_accept_o,
    output logic                          rec_accept_o,
    output chan_state_e                   state_o             [NumChannels],
    output chan_state_e                   state_next_o        [NumChannels],
    output gen_t                          gen_o               [NumChannels],
    output block_t                        next_block_o        [NumChannels],
    output stop_cause_e                   cause_o             [NumChannels],
    output logic        [NumChannels-1:0] has_epoch_o,
    output logic        [NumChannels-1:0] outstanding_o,
    output logic        [NumChannels-1:0] refused_o,
    output logic        [NumChannels-1:0] spacing_refused_o,
    output logic        [NumChannels-1:0] in_flight_o,
    output logic        [NumChannels-1:0] prefetched_o,
    output logic        [NumChannels-1:0] stopped_o,
    output logic        [NumChannels-1:0] woken_o,
    output logic        [NumChannels-1:0] prop_busy_o,
    output logic        [NumChannels-1:0] rescaled_o,
    output logic        [NumChannels-1:0] loop_told_o,
    output logic                          refuse_pulse_o
);

  chan_state_e                   state_q           [NumChannels];
  chan_state_e                   state_d           [NumChannels];
  gen_t                          gen_q             [NumChannels];
  gen_t                          gen_d             [NumChannels];
  block_t                        next_block_q      [NumChannels];
  block_t                        next_block_d      [NumChannels];
  stop_cause_e                   cause_q           [NumChannels];
  stop_cause_e                   cause_d           [NumChannels];
  logic        [NumChannels-1:0] has_epoch_q;
  logic        [NumChannels-1:0] has_epoch_d;
  logic        [NumChannels-1:0] outstanding_q;
  logic        [NumChannels-1:0] outstanding_d;
  logic        [NumChannels-1:0] refused_q;
  logic        [NumChannels-1:0] refused_d;
  logic        [NumChannels-1:0] spacing_refused_q;
  logic        [NumChannels-1:0] spacing_refused_d;
  logic        [NumChannels-1:0] in_flight_q;
  logic        [NumChannels-1:0] in_flight_d;
  logic        [NumChannels-1:0] prefetched_q;
  logic        [NumChannels-1:0] prefetched_d;
  logic        [NumChannels-1:0] stopped_d;
  logic        [NumChannels-1:0] stopped_q;
  logic        [NumChannels-1:0] woken_q;
  logic        [NumChannels-1:0] woken_d;
  logic        [NumChannels-1:0] prop_busy_q;
  logic        [NumChannels-1:0] prop_busy_d;
  logic        [NumChannels-1:0] rescaled_q;
  logic        [NumChannels-1:0] rescaled_d;
  logic        [NumChannels-1:0] loop_told_q;
  logic        [NumChannels-1:0] loop_told_d;
  logic                          refuse_pulse_q;

  // Events after the generation check
  logic                          wb_accept;
  logic                          rec_accept;
  logic                          ack_accept;
  logic                          host_stop;
  logic                          spacing_accept;

  // Event decode
  assign wb_accept = wb_valid_i && in_flight_q[wb_chan_i] && (wb_gen_i == gen_q[wb_chan_i]);
  assign rec_accept = rec_valid_i && (state_q[rec_chan_i] != ChIdle)
      && (rec_gen_i == gen_q[rec_chan_i]);
  assign ack_accept = ack_valid_i && (state_q[ack_chan_i] != ChIdle)
      && (ack_gen_i == gen_q[ack_chan_i]);
  assign host_stop = stop_valid_i
      && ((state_q[stop_chan_i] == ChActive) || (state_q[stop_chan_i] == ChSleeping));
  assign spacing_accept = spacing_refused_i && (state_q[spacing_chan_i] != ChIdle);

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
      rescaled_d[chan]        = rescaled_q[chan] && go_i;
      loop_told_d[chan]       = loop_told_q[chan] && go_i;

      // Start
      if (init_accept_i && (init_chan_i == chan_t'(chan))) begin
        state_d[chan]           = ChActive;
        gen_d[chan]             = gen_q[chan] + GenW'(1);
        next_block_d[chan]      = init_block_i;
        has_epoch_d[chan]       = init_has_epoch_i;
        outstanding_d[chan]     = 1'b0;
        refused_d[chan]         = 1'b0;
        spacing_refused_d[chan] = 1'b0;
        woken_d[chan]           = 1'b0;
        rescaled_d[chan]        = 1'b0;
        loop_told_d[chan]       = 1'b0;
      end
      if (init_refuse_i && (init_chan_i == chan_t'(chan))) begin
        refused_d[chan] = 1'b1;
      end

      // Job register and lane
      if (commit_i && (pick_chan_i == chan_t'(chan))) begin
        prefetched_d[chan] = 1'b1;
        next_block_d[chan] = next_block_q[chan] + BlockW'(1);
      end
      if (abort_i && (job_chan_i == chan_t'(chan))) begin
        prefetched_d[chan] = 1'b0;
        next_block_d[chan] = job_block_i;
      end
      if (job_take_i && (job_chan_i == chan_t'(chan))) begin
        prefetched_d[chan] = 1'b0;
        in_flight_d[chan]  = 1'b1;
      end
      if (wb_accept && (wb_chan_i == chan_t'(chan))) begin
        in_flight_d[chan] = 1'b0;
        has_epoch_d[chan] = wb_next_has_epoch_i;
      end

      // Propagation and rescale
      if (prop_read_i && (prop_sel_chan_i == chan_t'(chan))) begin
        prop_busy_d[chan] = 1'b1;
      end
      if (prop_rsp_valid_i && (prop_rsp_chan_i == chan_t'(chan))) begin
        prop_busy_d[chan] = 1'b0;
      end
      if (prop_write_wake_i && (prop_rsp_chan_i == chan_t'(chan))) begin
        woken_d[chan]      = 1'b1;
        next_block_d[chan] = wake_block_i;
        has_epoch_d[chan]  = prop_rsp_has_epoch_i;
      end
      if (prop_write_rescale_i && (prop_rsp_chan_i == chan_t'(chan))) begin
        rescaled_d[chan]  = 1'b1;
        has_epoch_d[chan] = prop_rsp_has_epoch_i;
      end
      if (wake_skip_i[chan]) begin
        woken_d[chan] = 1'b1;
      end
      if (rescale_take_i && (rescale_chan_i == chan_t'(chan)) && (rescale_gen_i == gen_q[chan])
          && (state_q[chan] == ChActive)) begin
        loop_told_d[chan] = 1'b1;
      end

      // Records and acknowledgements
      if (ack_accept && (ack_chan_i == chan_t'(chan))) begin
        outstanding_d[chan] = 1'b0;
      end
      if (rec_accept && (rec_chan_i == chan_t'(chan))) begin
        outstanding_d[chan] = 1'b1;
      end
      if (spacing_accept && (spacing_chan_i == chan_t'(chan))) begin
        spacing_refused_d[chan] = 1'b1;
      end

      // Stops, stream break first, then overrun, then host. Like a host stop, a break leaves a
      // stopping channel alone, so its first cause and stop strobe stand.
      if (break_i && ((state_q[chan] == ChActive) || (state_q[chan] == ChSleeping))) begin
        state_d[chan]   = ChStopping;
        cause_d[chan]   = StopStreamBreak;
        stopped_d[chan] = 1'b1;
      end else if ((state_q[chan] == ChActive) && overrun_i[chan]) begin
        state_d[chan]   = ChStopping;
        cause_d[chan]   = StopOverrun;
        stopped_d[chan] = 1'b1;
      end else if (host_stop && (stop_chan_i == chan_t'(chan))) begin
        state_d[chan] = ChStopping;
        cause_d[chan] = StopHost;
      end else if ((state_q[chan] == ChStopping) && quiet_i[chan] && !prop_busy_q[chan]) begin
        state_d[chan] = ChIdle;
      end else if (go_sleep_i[chan]) begin
        state_d[chan] = ChSleeping;
      end else if ((state_q[chan] == ChSleeping) && woken_q[chan] && !sleep_i) begin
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
      refuse_pulse_q    <= 1'b0;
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
      refuse_pulse_q    <= init_refuse_i;
    end
  end


  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      state_o[chan]      = state_q[chan];
      state_next_o[chan] = state_d[chan];
      gen_o[chan]        = gen_q[chan];
      next_block_o[chan] = next_block_q[chan];
      cause_o[chan]      = cause_q[chan];
    end
  end

  assign wb_accept_o       = wb_accept;
  assign rec_accept_o      = rec_accept;
  assign has_epoch_o       = has_epoch_q;
  assign outstanding_o     = outstanding_q;
  assign refused_o         = refused_q;
  assign spacing_refused_o = spacing_refused_q;
  assign in_flight_o       = in_flight_q;
  assign prefetched_o      = prefetched_q;
  assign stopped_o         = stopped_q;
  assign woken_o           = woken_q;
  assign prop_busy_o       = prop_busy_q;
  assign rescaled_o        = rescaled_q;
  assign loop_told_o       = loop_told_q;
  assign refuse_pulse_o    = refuse_pulse_q;

  `MSL_ASSERT(
      CurrentWriteBack,
      wb_valid_i && (state_q[wb_chan_i] != ChIdle) && (wb_gen_i == gen_q[wb_chan_i]) |-> in_flight_q[wb_chan_i],
      clk_i, rst_ni)

  for (genvar chan = 0; chan < NumChannels; chan++) begin : gen_chan_checks
    `MSL_ASSERT(IdleNotBusy, (state_q[chan] == ChIdle) |-> !prop_busy_q[chan], clk_i, rst_ni)
  end

endmodule
