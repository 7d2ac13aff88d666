// Carrier NCO of the lane: a 64-bit phase per word and the octants of its 16 samples.
// The word phase advances by 16 increments, with the carry into the cycle count taken
// one word late to keep the recurrence to one 32-bit add. Sample phases are phase plus
// k times the increment, built from the four multiples 0..3 and a shifted copy of them.
`include "msl_assert.svh"

module msl_carrier_nco
  import msl_pkg::*;
  import msl_lane_pkg::QuarterSamples;
  import msl_lane_pkg::WordQuarters;
#(
    localparam int unsigned CycleDeltaW = 6
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // job start
    input  logic                                       load_i,
    input  logic [          NcoW-1:0]                  phase_i,
    input  logic [          NcoW-1:0]                  cycles_i,
    input  logic [          NcoW-1:0]                  inc_i,
    input  logic [          NcoW-1:0]                  next_inc_i,
    // one word
    input  logic                                       advance_i,
    input  logic                                       switch_i,
    // sample phases, two cycles after the advance
    output logic                                       valid_o,
    output logic [SamplesPerWord-1:0][      TrigW-1:0] octant_o,
    output logic [SamplesPerWord-1:0][       NcoW-1:0] sample_phase_o,
    output logic [SamplesPerWord-1:0][CycleDeltaW-1:0] cycle_delta_o,
    output logic [          NcoW-1:0]                  word_cycles_o,
    output logic [          NcoW-1:0]                  word_inc_o,
    // state at the next word
    output logic [          NcoW-1:0]                  phase_o,
    output logic [          NcoW-1:0]                  cycles_o,
    output logic [          NcoW-1:0]                  inc_o
);

  localparam int unsigned MultW = NcoW + 2;
  localparam int unsigned SumW = NcoW + 6;

  // NCO state
  logic        [ NcoW-1:0] phase_q;
  logic        [ NcoW-1:0] cycles_q;
  logic        [ NcoW-1:0] carry_q;
  logic        [ NcoW-1:0] inc_q;
  logic        [ NcoW-1:0] next_inc_q;
  logic signed [MultW-1:0] inc3_q;
  logic signed [MultW-1:0] next_inc3_q;

  logic        [   NcoW:0] phase_sum;
  logic        [ NcoW-1:0] word_cycles;

  assign phase_sum   = {1'b0, phase_q} + {1'b0, inc_q[NcoW-5:0], 4'b0};
  assign word_cycles = cycles_q + carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      cycles_q    <= '0;
      carry_q     <= '0;
      inc_q       <= '0;
      next_inc_q  <= '0;
      inc3_q      <= '0;
      next_inc3_q <= '0;
    end else if (load_i) begin
      phase_q     <= phase_i;
      cycles_q    <= cycles_i;
      carry_q     <= '0;
      inc_q       <= inc_i;
      next_inc_q  <= next_inc_i;
      inc3_q      <= MultW'(signed'(inc_i)) + MultW'(signed'({inc_i, 1'b0}));
      next_inc3_q <= MultW'(signed'(next_inc_i)) + MultW'(signed'({next_inc_i, 1'b0}));
    end else if (advance_i) begin
      phase_q  <= phase_sum[NcoW-1:0];
      cycles_q <= word_cycles;
      carry_q  <= NcoW'(signed'(inc_q[NcoW-1:NcoW-4])) + NcoW'(phase_sum[NcoW]);
      if (switch_i) begin
        inc_q  <= next_inc_q;
        inc3_q <= next_inc3_q;
      end
    end
  end

  assign phase_o  = phase_q;
  assign cycles_o = word_cycles;
  assign inc_o    = inc_q;

  // Stage 1: phase plus 0..3 increments
  logic                    s1_valid_q;
  logic signed [ SumW-1:0] s1_low_q    [QuarterSamples];
  logic signed [MultW-1:0] s1_inc3_q;
  logic        [ NcoW-1:0] s1_inc_q;
  logic        [ NcoW-1:0] s1_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_inc3_q   <= '0;
      s1_inc_q    <= '0;
      s1_cycles_q <= '0;
      for (int j = 0; j < QuarterSamples; j++) begin
        s1_low_q[j] <= '0;
      end
    end else begin
      s1_valid_q <= advance_i && !load_i;
      if (advance_i) begin
        s1_low_q[0] <= SumW'(phase_q);
        s1_low_q[1] <= SumW'(phase_q) + SumW'(signed'(inc_q));
        s1_low_q[2] <= SumW'(phase_q) + SumW'(signed'({inc_q, 1'b0}));
        s1_low_q[3] <= SumW'(phase_q) + SumW'(inc3_q);
        s1_inc3_q   <= inc3_q;
        s1_inc_q    <= inc_q;
        s1_cycles_q <= word_cycles;
      end
    end
  end

  // Stage 2: add 0, 4, 8 or 12 increments
  logic signed [SumW-1:0] quad      [  WordQuarters];
  logic signed [SumW-1:0] sample_sum[SamplesPerWord];

  always_comb begin
    quad[0] = '0;
    quad[1] = SumW'(signed'({s1_inc_q, 2'b0}));
    quad[2] = SumW'(signed'({s1_inc_q, 3'b0}));
    quad[3] = SumW'(signed'({s1_inc3_q, 2'b0}));
    for (int k = 0; k < SamplesPerWord; k++) begin
      sample_sum[k] = s1_low_q[k%QuarterSamples] + quad[k/QuarterSamples];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o        <= 1'b0;
      octant_o       <= '0;
      sample_phase_o <= '0;
      cycle_delta_o  <= '0;
      word_cycles_o  <= '0;
      word_inc_o     <= '0;
    end else begin
      valid_o <= s1_valid_q;
      if (s1_valid_q) begin
        for (int k = 0; k < SamplesPerWord; k++) begin
          octant_o[k]       <= sample_sum[k][NcoW-1-:TrigW];
          sample_phase_o[k] <= sample_sum[k][NcoW-1:0];
          cycle_delta_o[k]  <= sample_sum[k][NcoW+:CycleDeltaW];
        end
        word_cycles_o <= s1_cycles_q;
        word_inc_o    <= s1_inc_q;
      end
    end
  end

  `MSL_ASSERT(NoAdvanceDuringLoad, load_i |-> !advance_i, clk_i, rst_ni)
  `MSL_ASSERT(TwoCycleLatency, $past(rst_ni, 2) |-> valid_o == $past(advance_i && !load_i, 2),
              clk_i, rst_ni)
  `MSL_ASSERT(FirstSampleAtPhase, valid_o |-> sample_phase_o[0] == $past(phase_q, 2), clk_i, rst_ni)
`ifndef SYNTHESIS
  logic [NcoW-1:0] last_phase;

  assign last_phase = sample_phase_o[0] + NcoW'(word_inc_o * NcoW'(SamplesPerWord - 1));
`endif

  `MSL_ASSERT(LastSampleOneWordOn, valid_o |-> sample_phase_o[SamplesPerWord-1] == last_phase,
              clk_i, rst_ni)

endmodule
