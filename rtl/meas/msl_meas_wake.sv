// Measurement wake window: the writer is near the latch sample or past it
//
// We run on the measurement unit's gated clock, which opens at least at the first word of every
// block. The window therefore starts two blocks ahead of LatchLeadSamples, so that near_o rises
// no later than a watch on the free-running clock would raise it. After the latch moves, busy_o
// keeps the clock open until the new latch has passed the settle stages.
`include "msl_assert.svh"

module msl_meas_wake
  import msl_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          enable_i,
    input  sample_index_t latch_sample_i,
    input  sample_index_t sample_index_i,
    output logic          near_o,
    output logic          busy_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned BlockLookahead = 2_048;
  localparam logic [WordW-1:0] WindowLead = WordW'(LatchLeadSamples + BlockLookahead);
  localparam int unsigned Stages = 3;

  // Parameter checks
  if (SampleIndexW != 2 * WordW) begin : gen_index_check
    $error("msl_meas_wake compares the sample index in two halves of WordW bits");
  end
  if (Stages != 3) begin : gen_stages_check
    $error("msl_meas_wake: BusyEnds assumes three settle stages");
  end

  // Window start, low half first
  logic [WordW-1:0] start_low_q;
  logic             borrow_q;
  logic [WordW-1:0] latch_low_q;
  logic [WordW-1:0] latch_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_low_q  <= '0;
      borrow_q     <= 1'b0;
      latch_low_q  <= '0;
      latch_high_q <= '0;
    end else begin
      {borrow_q, start_low_q} <= {1'b0, latch_sample_i[WordW-1:0]} - {1'b0, WindowLead};
      latch_low_q             <= latch_sample_i[WordW-1:0];
      latch_high_q            <= latch_sample_i[SampleIndexW-1:WordW];
    end
  end

  // Latch not yet through the stages
  logic              moved;
  logic [Stages-1:0] settle_q;

  assign moved = latch_sample_i != {latch_high_q, latch_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[Stages-2:0], moved};
    end
  end

  assign busy_o = moved || (settle_q != '0);

  // A latch closer than WindowLead to sample 0 opens the window at once
  logic [WordW-1:0] start_high_q;
  logic [WordW-1:0] start_low_2q;
  logic             at_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_high_q <= '0;
      start_low_2q <= '0;
      at_zero_q    <= 1'b0;
    end else begin
      start_high_q <= latch_high_q - WordW'(borrow_q);
      start_low_2q <= start_low_q;
      at_zero_q    <= borrow_q && (latch_high_q == '0);
    end
  end

  // Writer against the window start, in halves
  logic high_greater_q;
  logic high_equal_q;
  logic low_reached_q;
  logic at_zero_2q;
  logic near_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_greater_q <= 1'b0;
      high_equal_q   <= 1'b0;
      low_reached_q  <= 1'b0;
      at_zero_2q     <= 1'b0;
      near_q         <= 1'b0;
    end else begin
      high_greater_q <= sample_index_i[SampleIndexW-1:WordW] > start_high_q;
      high_equal_q   <= sample_index_i[SampleIndexW-1:WordW] == start_high_q;
      low_reached_q  <= sample_index_i[WordW-1:0] >= start_low_2q;
      at_zero_2q     <= at_zero_q;
      near_q         <= at_zero_2q || high_greater_q || (high_equal_q && low_reached_q);
    end
  end

  assign near_o = enable_i && near_q;

  `MSL_ASSERT_KNOWN(LatchKnown, latch_sample_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Window against a full-width compare, two edges behind the writer
  sample_index_t sample_index_1q;
  sample_index_t sample_index_2q;
  logic          in_window;

  always_ff @(posedge clk_i) begin
    sample_index_1q <= sample_index_i;
    sample_index_2q <= sample_index_1q;
  end

  assign in_window = (latch_sample_i < SampleIndexW'(WindowLead))
      || (sample_index_2q >= latch_sample_i - SampleIndexW'(WindowLead));
`endif

  // The window settles four edges after a move, and busy_o ends Stages + 1 edges after it
  `MSL_ASSERT(NearInWindow, !busy_o && $past(rst_ni, 4) |-> near_o == (enable_i && in_window),
              clk_i, rst_ni)
  `MSL_ASSERT(BusyRisesOnMove, $rose(busy_o) |-> moved, clk_i, rst_ni)
  `MSL_ASSERT(BusyEnds, busy_o |-> moved || $past(moved) || $past(moved, 2) || $past(moved, 3),
              clk_i, rst_ni)

endmodule
