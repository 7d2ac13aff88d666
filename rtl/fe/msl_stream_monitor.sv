// Stream break detection: FIFO clears and stalled sample streams
`include "msl_assert.svh"

module msl_stream_monitor (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_start_i,
    input  logic        word_strobe_i,
    input  logic        fe_enable_i,
    input  logic [31:0] stall_limit_i,
    input  logic        host_clear_i,
    output logic        stream_break_o,
    output logic        break_o
);

  localparam int unsigned CountW = 32;

  // Stall timer
  // We compare against the limit minus one, registered, so the cycle holds only one
  // 32-bit operation. It resets to all ones so the first cycle after reset cannot match.
  logic [CountW-1:0] limit_m1_q;
  logic [CountW-1:0] idle_cycles_q;
  logic              stalled_q;
  logic              idle;
  logic              stall_event;

  assign idle        = fe_enable_i && (stall_limit_i != '0) && !word_strobe_i;
  assign stall_event = idle && !stalled_q && (idle_cycles_q == limit_m1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_m1_q    <= '1;
      idle_cycles_q <= '0;
      stalled_q     <= 1'b0;
    end else begin
      limit_m1_q <= stall_limit_i - 1'b1;
      if (!idle) begin
        idle_cycles_q <= '0;
        stalled_q     <= 1'b0;
      end else if (stall_event) begin
        stalled_q <= 1'b1;
      end else if (!stalled_q) begin
        idle_cycles_q <= idle_cycles_q + 1'b1;
      end
    end
  end

  // Sticky flag
  logic break_event;
  logic stream_break_q;
  logic break_q;

  assign break_event = clear_start_i || stall_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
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

  `MSL_ASSERT(BreakSetsFlag, break_o |-> stream_break_o, clk_i, rst_ni)
  `MSL_ASSERT(FlagFallsOnHostClear, $fell(stream_break_o) |-> $past(host_clear_i), clk_i, rst_ni)
  `MSL_ASSERT(StallOncePerGap, stall_event |=> !stall_event, clk_i, rst_ni)

endmodule
