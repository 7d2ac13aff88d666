// Single-cycle pulse crossing through a toggle and a level synchronizer
//
// Every source pulse flips a toggle flop, the toggle is synchronized into the destination
// domain, and an edge detector there turns each flip back into one pulse. Pulses closer
// together than the round trip of the synchronizer would merge, so MIN_GAP source cycles
// must separate them. Reset both domains together, because a reset of one side alone can
// emit or swallow a single pulse.
`include "msl_assert.svh"

module msl_sync_pulse #(
    parameter int unsigned STAGES  = 2,
    parameter int unsigned MIN_GAP = 4
) (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  logic toggle_q;
  logic toggle_sync;
  logic toggle_seen_q;

  // Source toggle
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      toggle_q <= !toggle_q;
    end
  end

  msl_sync_bit #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (toggle_q),
      .q_o   (toggle_sync)
  );

  // Edge detect
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      toggle_seen_q <= 1'b0;
    end else begin
      toggle_seen_q <= toggle_sync;
    end
  end

  assign dst_pulse_o = toggle_sync ^ toggle_seen_q;

`ifndef SYNTHESIS
  // Source pulse spacing
  localparam int unsigned GapW = $clog2(MIN_GAP + 1);
  localparam logic [GapW-1:0] GapFull = GapW'(MIN_GAP);

  logic [GapW-1:0] gap_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      gap_q <= GapFull;
    end else if (src_pulse_i) begin
      gap_q <= '0;
    end else if (gap_q != GapFull) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  `MSL_ASSERT(PulseSpacing, src_pulse_i |-> gap_q == GapFull, src_clk_i, src_rst_ni)
`endif

  `MSL_ASSERT_KNOWN(PulseKnown, dst_pulse_o, dst_clk_i, dst_rst_ni)

endmodule
