// Candidate stage of the scheduler.
// Every cycle we compute each channel's age, write_block - next_block, and from it whether
// the channel may be picked or is overrun, after the sleep and rescale holds. The results are
// registered for the pick tree, and the holds are registered once more for the live check of
// the tree's winner.
`include "msl_assert.svh"

module msl_sched_elig
  import msl_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned AgeW        = 6,
    // Ages 1 to ReadyLimit are schedulable
    parameter int unsigned ReadyLimit  = 62
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  block_t                                  write_block_i,
    input  block_t                                  stream_start_block_i,
    input  logic                                    sleep_i,
    input  block_t                                  off_block_i,
    input  block_t                                  wake_block_i,
    input  logic                                    go_i,
    input  block_t                                  switch_block_i,
    input  chan_state_e                             state_i             [NumChannels],
    input  block_t                                  next_block_i        [NumChannels],
    input  logic        [NumChannels-1:0]           has_epoch_i,
    input  logic        [NumChannels-1:0]           outstanding_i,
    input  logic        [NumChannels-1:0]           in_flight_i,
    input  logic        [NumChannels-1:0]           prefetched_i,
    input  logic        [NumChannels-1:0]           prop_busy_i,
    input  logic        [NumChannels-1:0]           rescaled_i,
    input  logic        [NumChannels-1:0]           loop_told_i,
    output logic        [NumChannels-1:0]           quiet_o,
    output logic        [NumChannels-1:0]           switched_o,
    output logic        [NumChannels-1:0]           sleep_hold_o,
    output logic        [NumChannels-1:0]           rescale_hold_o,
    output logic        [NumChannels-1:0]           go_sleep_o,
    output logic        [NumChannels-1:0]           held_o,
    output logic                                    hold_edge_o,
    output logic        [NumChannels-1:0]           eligible_next_o,
    output logic        [NumChannels-1:0]           eligible_o,
    output logic        [NumChannels-1:0]           overrun_o,
    output logic        [NumChannels-1:0][AgeW-1:0] age_o
);

  // OverrunAge and above is overrun, and zero or negative means the block is not complete yet
  localparam int unsigned OverrunAge = ReadyLimit + 1;

  // Blocks older than the stream start were written before the last FIFO clear. A channel
  // whose next block is one of them is overrun, so the age limit saturates at the ring.
  block_t            stream_age;
  logic   [AgeW-1:0] stream_age_limit;

  assign stream_age       = write_block_i - stream_start_block_i;
  assign stream_age_limit = (stream_age[BlockW-1:AgeW] == '0) ? stream_age[AgeW-1:0] : '1;

  // Age of the wake block
  // A channel held inside the last off interval after the sequencer is back in ON reads W
  // first, so its overrun is judged on W. It is never overrun while the sequencer sleeps.
  block_t wake_age;
  logic   wake_late;

  assign wake_age = write_block_i - wake_block_i;
  assign wake_late = !sleep_i && !wake_age[BlockW-1] && ((wake_age >= BlockW'(OverrunAge))
      || ((wake_age[BlockW-1:AgeW] == '0) && (wake_age[AgeW-1:0] > stream_age_limit)));

  // Sleep and rescale holds
  // A channel is parked at or after Boff while the sequencer sleeps, and at or after B until it
  // has been switched while the rate switch goes. Back in ON, a channel whose next block lies
  // from Boff to W - 1 is still parked, so that a start taken after the last propagation, or a
  // channel that reaches Boff only then, sleeps and is propagated before it runs again.
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      block_t to_off;
      block_t to_wake;
      block_t to_switch;
      to_off = next_block_i[chan] - off_block_i;
      to_wake = next_block_i[chan] - wake_block_i;
      to_switch = next_block_i[chan] - switch_block_i;
      quiet_o[chan] = !in_flight_i[chan] && !prefetched_i[chan] && !outstanding_i[chan];
      switched_o[chan] = rescaled_i[chan] && loop_told_i[chan];
      sleep_hold_o[chan] = !to_off[BlockW-1] && (sleep_i || to_wake[BlockW-1]);
      rescale_hold_o[chan] = go_i && !switched_o[chan] && !to_switch[BlockW-1];
      go_sleep_o[chan] = (state_i[chan] == ChActive) && sleep_hold_o[chan] && quiet_o[chan]
          && !prop_busy_i[chan] && !wake_late;
    end
  end

  // The live check of the winner reads the holds one cycle late, so no winner is taken in the
  // cycle a hold starts or moves to another block. The sequencer moves Boff and W only as sleep
  // rises, but in ON they still bound a hold, so any move of them counts.
  logic   [NumChannels-1:0] held_q;
  logic                     pwr_sleep_q;
  block_t                   pwr_off_block_q;
  block_t                   pwr_wake_block_q;
  logic                     rs_go_q;
  block_t                   rs_block_q;
  assign hold_edge_o = (sleep_i && !pwr_sleep_q) || (pwr_off_block_q != off_block_i)
      || (!sleep_i && (pwr_wake_block_q != wake_block_i))
      || (go_i && !(rs_go_q && (rs_block_q == switch_block_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q           <= '0;
      pwr_sleep_q      <= 1'b0;
      pwr_off_block_q  <= '0;
      pwr_wake_block_q <= '0;
      rs_go_q          <= 1'b0;
      rs_block_q       <= '0;
    end else begin
      held_q           <= sleep_hold_o | rescale_hold_o;
      pwr_sleep_q      <= sleep_i;
      pwr_off_block_q  <= off_block_i;
      pwr_wake_block_q <= wake_block_i;
      rs_go_q          <= go_i;
      rs_block_q       <= switch_block_i;
    end
  end

  assign held_o = held_q;

  // Candidate ages and eligibility
  logic [NumChannels-1:0]           overrun_d;
  logic [NumChannels-1:0][AgeW-1:0] age_d;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      block_t age;
      logic   ready;
      logic   late;
      logic   active;
      age = write_block_i - next_block_i[chan];
      ready = (age[BlockW-1:AgeW] == '0) && (age[AgeW-1:0] != '0)
          && (age[AgeW-1:0] <= AgeW'(ReadyLimit));
      late = !age[BlockW-1] && ((age >= BlockW'(OverrunAge))
          || ((age[BlockW-1:AgeW] == '0) && (age[AgeW-1:0] > stream_age_limit)));
      active = (state_i[chan] == ChActive);
      // The record rule of a channel in the lane is settled when its write-back arrives
      eligible_next_o[chan] = active && ready && !prefetched_i[chan]
          && !sleep_hold_o[chan] && !rescale_hold_o[chan]
          && (in_flight_i[chan] || !(has_epoch_i[chan] && outstanding_i[chan]));
      overrun_d[chan] = active && (sleep_hold_o[chan] ? wake_late : late);
      age_d[chan] = age[AgeW-1:0];
    end
  end

  logic [NumChannels-1:0]           eligible_q;
  logic [NumChannels-1:0]           overrun_q;
  logic [NumChannels-1:0][AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
      overrun_q  <= '0;
      age_q      <= '0;
    end else begin
      eligible_q <= eligible_next_o;
      overrun_q  <= overrun_d;
      age_q      <= age_d;
    end
  end

  assign eligible_o = eligible_q;
  assign overrun_o  = overrun_q;
  assign age_o      = age_q;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : gen_chan_checks
    `MSL_ASSERT(EligibleInWindow,
                eligible_q[chan] |-> (age_q[chan] != '0) && (age_q[chan] <= AgeW'(ReadyLimit)),
                clk_i, rst_ni)
  end

endmodule
