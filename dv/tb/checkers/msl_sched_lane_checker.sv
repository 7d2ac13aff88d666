// Scheduler checker: the lane's own view of the jobs it holds, and the scheduler's inputs
//
// We follow the channels whose blocks the lane holds from the job and write-back handshakes
// alone. A job must never be taken for a channel the lane already holds, a write-back must
// return a held block of the same generation, and the held set must equal the scheduler's
// in-flight set. The scheduler proof assumes the rules on its sequencer and rate-switch
// inputs, so we check them here on the scheduler's own clock.
`include "msl_assert.svh"

/* verilator coverage_off */
module msl_sched_lane_checker
  import msl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              lane_clk_i,
    input logic                              sched_clk_i,
    input logic                              job_valid_i,
    input logic                              job_ready_i,
    input lane_job_t                         job_i,
    input logic                              wb_valid_i,
    input lane_writeback_t                   wb_i,
    input logic            [NumChannels-1:0] in_flight_i,
    input chan_status_t    [NumChannels-1:0] status_i,
    input pwr_sched_t                        pwr_i,
    input rs_sched_t                         rs_i,
    input logic                              rs_done_i,
    input logic                              break_i,
    input logic                              mem_sleep_i,
    input logic                              asleep_i
);

  // Lane model
  logic                   job_take;
  logic [NumChannels-1:0] lane_holds_q;
  gen_t [NumChannels-1:0] lane_gen_q;
  logic [NumChannels-1:0] gen_stale;

  assign job_take = job_valid_i && job_ready_i;

  always_ff @(posedge lane_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_holds_q <= '0;
      lane_gen_q   <= '0;
    end else begin
      if (wb_valid_i) begin
        lane_holds_q[wb_i.chan] <= 1'b0;
      end
      if (job_take) begin
        lane_holds_q[job_i.chan] <= 1'b1;
        lane_gen_q[job_i.chan]   <= job_i.gen;
      end
    end
  end

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      gen_stale[chan] = lane_holds_q[chan] && (lane_gen_q[chan] != status_i[chan].gen);
    end
  end

  `MSL_ASSERT(JobForFreeChannel, job_take |-> !lane_holds_q[job_i.chan], lane_clk_i, rst_ni)
  `MSL_ASSERT(WritebackOfHeldBlock,
              wb_valid_i |-> lane_holds_q[wb_i.chan] && (wb_i.gen == lane_gen_q[wb_i.chan]),
              lane_clk_i, rst_ni)
  `MSL_ASSERT(LaneMatchesInFlight, lane_holds_q == in_flight_i, clk_i, rst_ni)
  `MSL_ASSERT(LaneGenCurrent, gen_stale == '0, clk_i, rst_ni)

  // Sequencer and rate-switch rules
  `MSL_ASSERT(PropagateOnlyAsleep, pwr_i.propagate |-> pwr_i.sleep, sched_clk_i, rst_ni)
  `MSL_ASSERT(SleepBlocksHeld, pwr_i.sleep && $past(pwr_i.sleep) |-> $stable({pwr_i.off_block,
                                                                              pwr_i.wake_block}),
              sched_clk_i, rst_ni)
  `MSL_ASSERT(PropagateHeld, $past(pwr_i.propagate) && pwr_i.sleep |-> pwr_i.propagate,
              sched_clk_i, rst_ni)
  `MSL_ASSERT(GoOnlyArmed, rs_i.go |-> rs_i.armed, sched_clk_i, rst_ni)
  `MSL_ASSERT(GoHeldUntilDone, $past(rs_i.go) |-> rs_i.go || $past(rs_done_i) || break_i,
              sched_clk_i, rst_ni)
  `MSL_ASSERT(GoBlockHeld, $past(rs_i.go) && rs_i.go |-> $stable({rs_i.block, rs_i.scale}),
              sched_clk_i, rst_ni)
  `MSL_ASSERT(ContextsSleepWhenAsleep, mem_sleep_i && !$past(mem_sleep_i) |-> $past(asleep_i)
                                       && asleep_i, sched_clk_i, rst_ni)

endmodule
/* verilator coverage_on */
