// Power and clock handshakes of the scheduler
// We tell the power sequencer when every channel is parked (asleep) and when every sleeping
// channel has been moved to its wake block (prop_done), and the rate switch when every active
// channel has been rescaled. The clock request keeps the scheduler's gated clock running while
// any of its inputs moves or any work is left.
`include "msl_assert.svh"

module msl_sched_power
  import msl_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  block_t                        write_block_i,
    input  block_t                        stream_start_block_i,
    input  logic                          stream_break_i,
    input  logic                          break_i,
    input  logic                          cmd_valid_i,
    input  logic                          stop_valid_i,
    input  logic                          wb_valid_i,
    input  logic                          rec_valid_i,
    input  logic                          spacing_refused_i,
    input  logic                          ack_valid_i,
    input  logic                          sleep_i,
    input  logic                          propagate_i,
    input  block_t                        off_block_i,
    input  logic                          go_i,
    input  logic                          armed_i,
    input  logic                          mem_sleep_i,
    input  logic                          awake_i,
    input  chan_state_e                   state_i             [NumChannels],
    input  chan_state_e                   state_next_i        [NumChannels],
    input  logic        [NumChannels-1:0] woken_i,
    input  logic        [NumChannels-1:0] prop_busy_i,
    input  logic        [NumChannels-1:0] in_flight_i,
    input  logic        [NumChannels-1:0] quiet_i,
    input  logic        [NumChannels-1:0] sleep_hold_i,
    input  logic        [NumChannels-1:0] switched_i,
    input  logic        [NumChannels-1:0] eligible_i,
    input  logic        [NumChannels-1:0] overrun_i,
    input  logic        [NumChannels-1:0] stopped_i,
    input  logic        [NumChannels-1:0] wake_skip_i,
    input  logic        [NumChannels-1:0] go_sleep_i,
    input  logic                          refused_i,
    input  logic                          init_accept_i,
    input  block_t                        init_block_i,
    input  logic                          cmd_pending_i,
    input  logic                          wb_pending_i,
    input  logic                          job_busy_i,
    input  logic                          job_work_i,
    input  logic                          prop_read_i,
    input  logic                          prop_cand_any_i,
    input  logic                          prop_req_valid_i,
    input  logic                          prop_rsp_valid_i,
    input  logic                          rescale_valid_i,
    output logic                          asleep_o,
    output logic                          prop_done_o,
    output logic                          rs_done_o,
    output logic                          ring_wake_o,
    output logic                          clk_req_o
);

  // Clocked cycles after the last event or work before the request drops
  localparam int unsigned LingerCycles = 8;
  localparam int unsigned LingerW = $clog2(LingerCycles + 1);

  logic asleep_q;
  logic prop_done_q;

  // Sleep, wake and switch status
  // Prop_done also waits for a channel that is still to go to sleep, such as one started
  // while the others are being propagated. Asleep and prop_done leave registered, so the
  // sequencer sees them one cycle late. To keep that safe, asleep also looks at the next
  // channel states, no command is taken while asleep_o is high, and prop_done_o stays low
  // while a command is offered or pending, because a start is the only other event that can
  // end either state.
  logic settled;
  logic parked_next;
  logic propagated;

  always_comb begin
    logic rescaled_all;
    settled      = !cmd_pending_i && !cmd_valid_i && !wb_pending_i && !job_busy_i
        && (in_flight_i == '0) && (prop_busy_i == '0) && !prop_read_i;
    propagated = (prop_busy_i == '0) && !cmd_pending_i && !cmd_valid_i;
    rescaled_all = 1'b1;
    parked_next = 1'b1;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if ((state_i[chan] != ChIdle) && (state_i[chan] != ChSleeping)) begin
        settled = 1'b0;
      end
      if ((state_next_i[chan] != ChIdle) && (state_next_i[chan] != ChSleeping)) begin
        parked_next = 1'b0;
      end
      if (((state_i[chan] == ChSleeping) && !woken_i[chan])
          || ((state_i[chan] == ChActive) && sleep_hold_i[chan])) begin
        propagated = 1'b0;
      end
      if ((state_i[chan] == ChActive) && !switched_i[chan]) begin
        rescaled_all = 1'b0;
      end
    end
    rs_done_o = go_i && rescaled_all;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asleep_q    <= 1'b0;
      prop_done_q <= 1'b0;
    end else begin
      asleep_q    <= settled && parked_next;
      prop_done_q <= propagated;
    end
  end

  assign asleep_o    = asleep_q;
  assign prop_done_o = prop_done_q;

  // Ring wake
  // A start before Boff while the sequencer sleeps must read its blocks out of the ring, which
  // is asleep in OFF. The sequencer takes the pulse in OFF only, because the ring is awake in
  // the other states anyway.
  block_t init_to_off;
  logic   ring_wake_q;

  assign init_to_off = init_block_i - off_block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wake_q <= 1'b0;
    end else begin
      ring_wake_q <= init_accept_i && sleep_i && init_to_off[BlockW-1];
    end
  end

  assign ring_wake_o = ring_wake_q;

  // Clock request
  // We run on a gated clock. The request covers every event input, every level input that a
  // scheduler flop samples and that differs from its copy at the last clocked edge, and any
  // work still pending, so that a stopped clock never holds back a change of state. It then
  // stays up for LingerCycles so that the eligibility flops and the pick tree drain before the
  // clock stops.
  block_t               block_seen_q;
  block_t               start_seen_q;
  logic                 sleep_level_seen_q;
  logic                 go_seen_q;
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
      if (((state_i[chan] == ChStopping) && quiet_i[chan] && !prop_busy_i[chan])
          || ((state_i[chan] == ChSleeping) && woken_i[chan] && !sleep_i)) begin
        chan_moving = 1'b1;
      end
    end
  end

  assign clk_events = cmd_valid_i || stop_valid_i || wb_valid_i || rec_valid_i
      || spacing_refused_i || ack_valid_i || break_i;

  // The blocks of the sequencer and the rate switch are not compared. Every channel reads
  // them, so their fanout leaves no time for a compare in front of the request. They are read
  // only while sleep or go is high and hold still while it is, and they change only while it
  // is low, so the two levels stand in for them. The copies in msl_sched_elig can then be stale
  // while the level is low, which the hold edge there covers. The writer's block has the same
  // fanout. It only ever steps by one, so its lowest bit tells a change.
  assign inputs_moved = (write_block_i[0] != block_seen_q[0])
      || (stream_start_block_i != start_seen_q)
      || (stream_break_i != break_seen_q) || (sleep_i != sleep_level_seen_q)
      || (propagate_i != propagate_seen_q) || (go_i != go_seen_q)
      || (armed_i != armed_seen_q) || (mem_sleep_i != sleep_seen_q)
      || (awake_i != awake_seen_q);

  // Work that the sequencer and rate-switch levels decide is taken from a flop, because the
  // full compare of those levels against every channel does not fit in front of the request.
  // This is safe one cycle late. A change of those levels raises the request by itself, and
  // a change of channel state keeps it up for LingerCycles, so the flop has caught up before
  // the clock can stop.
  logic parked_work;
  logic parked_work_q;

  assign parked_work = prop_cand_any_i || (wake_skip_i != '0) || (go_sleep_i != '0) || chan_moving;

  assign work_pending = job_work_i || cmd_pending_i || wb_pending_i || (prop_busy_i != '0)
      || parked_work_q || prop_req_valid_i || prop_rsp_valid_i || rescale_valid_i
      || (eligible_i != '0) || (overrun_i != '0) || (stopped_i != '0) || refused_i || ring_wake_q
      || (!mem_sleep_i && !awake_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_seen_q       <= '0;
      start_seen_q       <= '0;
      sleep_level_seen_q <= 1'b0;
      go_seen_q          <= 1'b0;
      break_seen_q       <= 1'b0;
      propagate_seen_q   <= 1'b0;
      armed_seen_q       <= 1'b0;
      sleep_seen_q       <= 1'b0;
      awake_seen_q       <= 1'b1;
      parked_work_q      <= 1'b0;
      linger_q           <= LingerW'(LingerCycles);
    end else begin
      block_seen_q       <= write_block_i;
      start_seen_q       <= stream_start_block_i;
      sleep_level_seen_q <= sleep_i;
      go_seen_q          <= go_i;
      break_seen_q       <= stream_break_i;
      propagate_seen_q   <= propagate_i;
      armed_seen_q       <= armed_i;
      sleep_seen_q       <= mem_sleep_i;
      awake_seen_q       <= awake_i;
      parked_work_q      <= parked_work;
      if (clk_events || inputs_moved || work_pending) begin
        linger_q <= LingerW'(LingerCycles);
      end else if (linger_q != '0) begin
        linger_q <= linger_q - LingerW'(1);
      end
    end
  end

  assign clk_req_o = clk_events || inputs_moved || work_pending || (linger_q != '0);

`ifndef SYNTHESIS
  // The request looks at the lowest bit of the writer's block only
  logic block_seen_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_seen_valid_q <= 1'b0;
    end else begin
      block_seen_valid_q <= 1'b1;
    end
  end

  `MSL_ASSERT(
      WriteBlockSteps,
      block_seen_valid_q |-> (write_block_i == block_seen_q) || (write_block_i == block_seen_q + BlockW'(1)),
      clk_i, rst_ni)
`endif

  // Asleep is registered from the next states, so it always matches the current ones
  for (genvar chan = 0; chan < NumChannels; chan++) begin : gen_chan_checks
    `MSL_ASSERT(AsleepParked,
                asleep_q |-> (state_i[chan] == ChIdle) || (state_i[chan] == ChSleeping), clk_i,
                rst_ni)
  end

endmodule
