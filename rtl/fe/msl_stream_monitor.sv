// Stream break detection: FIFO clears and stalled sample streams
//
// The stall count is split. Its low bits are a short prescaler on the free-running clock, and
// the high bits, the flags and the break strobe sit behind our own gate, which opens only when
// the prescaler wraps, a count has to restart, the limit is reached or an event arrives. The
// count is exact to the cycle, and a stopped sample clock is still found with every gate shut.
`include "msl_assert.svh"

module msl_stream_monitor
  import msl_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   test_mode_i,
    input  logic                   clk_force_i,
    output logic                   clk_en_o,
    input  logic                   clear_start_i,
    input  logic                   word_strobe_i,
    input  logic                   fe_enable_i,
    input  logic [StallCountW-1:0] stall_limit_i,
    input  logic                   host_clear_i,
    output logic                   stream_break_o,
    output logic                   break_o
);

  localparam int unsigned PrescaleW = 8;
  localparam int unsigned TicksW = StallCountW - PrescaleW;

  // Clock gate
  logic gated_clk;
  logic clk_req;
  logic clk_en;

  assign clk_en   = clk_req || clk_force_i || !rst_ni;
  assign clk_en_o = clk_en;

  msl_clock_gate u_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en),
      .test_mode_i(test_mode_i),
      .clk_o      (gated_clk)
  );

  // Stall count
  // {ticks_q, prescale_q} counts the idle cycles of the current gap including this one, so it
  // restarts at 1 and the limit is compared as it stands. The compare is not an equality,
  // because the host may lower the limit below the count in the middle of a gap. The prescaler
  // runs free and the ticks move only at its wrap, so the gated part sees one cycle in
  // 2^PrescaleW while a stream is stalled and none while words come at least that often.
  logic [PrescaleW-1:0] prescale_q;
  logic [   TicksW-1:0] ticks_q;
  logic                 stalled_q;
  logic                 idle;
  logic                 stall_event;
  logic                 counting;
  logic                 tick;
  logic                 restart;

  assign idle        = fe_enable_i && (stall_limit_i != '0) && !word_strobe_i;
  assign stall_event = idle && !stalled_q && ({ticks_q, prescale_q} >= stall_limit_i);
  assign counting    = idle && !stalled_q && !stall_event;
  assign tick        = counting && (prescale_q == '1);
  assign restart     = !idle && ((ticks_q != '0) || stalled_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= PrescaleW'(1);
    end else if (!idle) begin
      prescale_q <= PrescaleW'(1);
    end else if (counting) begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q   <= '0;
      stalled_q <= 1'b0;
    end else if (!idle) begin
      ticks_q   <= '0;
      stalled_q <= 1'b0;
    end else if (stall_event) begin
      stalled_q <= 1'b1;
    end else if (tick) begin
      ticks_q <= ticks_q + 1'b1;
    end
  end

  // Sticky flag
  logic break_event;
  logic stream_break_q;
  logic break_q;

  assign break_event = clear_start_i || stall_event;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_break_q <= 1'b0;
      break_q        <= 1'b0;
    end else begin
      break_q <= break_event;
      if (break_event) begin
        stream_break_q <= 1'b1;
      end else if (host_clear_i) begin
        stream_break_q <= 1'b0;
      end
    end
  end

  assign stream_break_o = stream_break_q;
  assign break_o        = break_q;

  // Clock request
  // The strobe stays in the request until it has fallen again.
  assign clk_req        = break_event || tick || restart || host_clear_i || break_q;

  `MSL_ASSERT(BreakSetsFlag, break_o |-> stream_break_o, clk_i, rst_ni)
  `MSL_ASSERT(FlagFallsOnHostClear, $fell(stream_break_o) |-> $past(host_clear_i), clk_i, rst_ni)
  `MSL_ASSERT(StallOncePerGap, stall_event |=> !stall_event, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Gated state
  logic [TicksW+2:0] gated_state;

  assign gated_state = {ticks_q, stalled_q, stream_break_q, break_q};

  `MSL_ASSERT(StillWithoutRequest, !clk_req |=> $stable(gated_state), clk_i, rst_ni)
`endif

endmodule
