// Earliest-deadline comparison tree over the 64 channels
//
// Three registered levels of 4:1 comparisons reduce the candidates to the one with the
// largest age, ties to the lowest channel. The result trails the inputs by three cycles,
// so the caller must check the winner against the live channel state before using it.
`include "msl_assert.svh"

module msl_sched_pick
  import msl_pkg::*;
#(
    parameter int unsigned AgeW = 6
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic  [NumChannels-1:0]           valid_i,
    input  logic  [NumChannels-1:0][AgeW-1:0] age_i,
    output logic                              valid_o,
    output chan_t                             chan_o,
    output logic  [       AgeW-1:0]           age_o
);

  localparam int unsigned Radix = 4;
  localparam int unsigned RadixW = $clog2(Radix);
  localparam int unsigned Level1 = NumChannels / Radix;
  localparam int unsigned Level2 = Level1 / Radix;
  localparam int unsigned Level1W = $clog2(Level1);

  if (Level2 != Radix) begin : gen_size_check
    $error("msl_sched_pick: the tree is built for 64 channels");
  end

  // Index of the oldest valid entry of four, ties to the lowest
  function automatic logic [RadixW-1:0] oldest_of_four(logic [Radix-1:0] valid,
                                                       logic [Radix-1:0][AgeW-1:0] age);
    logic              low_pick;
    logic              high_pick;
    logic [RadixW-1:0] low;
    logic [RadixW-1:0] high;
    logic              high_wins;
    low_pick  = valid[1] && (!valid[0] || (age[1] > age[0]));
    high_pick = valid[3] && (!valid[2] || (age[3] > age[2]));
    low       = low_pick ? RadixW'(1) : RadixW'(0);
    high      = high_pick ? RadixW'(3) : RadixW'(2);
    high_wins = valid[high] && (!valid[low] || (age[high] > age[low]));
    return high_wins ? high : low;
  endfunction

  logic  [Level1-1:0]              valid1_q;
  logic  [Level1-1:0][   AgeW-1:0] age1_q;
  logic  [Level1-1:0][ RadixW-1:0] sel1_q;
  logic  [Level2-1:0]              valid2_q;
  logic  [Level2-1:0][   AgeW-1:0] age2_q;
  logic  [Level2-1:0][  ChanW-1:0] chan2_q;
  logic                            valid3_q;
  logic  [  AgeW-1:0]              age3_q;
  chan_t                           chan3_q;

  logic  [Level1-1:0][ RadixW-1:0] sel1;
  logic  [Level2-1:0][Level1W-1:0] entry2;
  logic  [RadixW-1:0]              sel3;

  // Winners of each group
  always_comb begin
    for (int group = 0; group < Level1; group++) begin
      sel1[group] = oldest_of_four(valid_i[group*Radix+:Radix], age_i[group*Radix+:Radix]);
    end
    for (int group = 0; group < Level2; group++) begin
      entry2[group] = Level1W'(group * Radix) +
          Level1W'(oldest_of_four(valid1_q[group*Radix+:Radix], age1_q[group*Radix+:Radix]));
    end
    sel3 = oldest_of_four(valid2_q, age2_q);
  end

  // Level 1: 64 to 16
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= '0;
      age1_q   <= '0;
      sel1_q   <= '0;
    end else begin
      for (int group = 0; group < Level1; group++) begin
        valid1_q[group] <= valid_i[group*Radix+int'(sel1[group])];
        age1_q[group]   <= age_i[group*Radix+int'(sel1[group])];
      end
      sel1_q <= sel1;
    end
  end

  // Level 2: 16 to 4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= '0;
      age2_q   <= '0;
      chan2_q  <= '0;
    end else begin
      for (int group = 0; group < Level2; group++) begin
        valid2_q[group] <= valid1_q[entry2[group]];
        age2_q[group]   <= age1_q[entry2[group]];
        chan2_q[group]  <= {entry2[group], sel1_q[entry2[group]]};
      end
    end
  end

  // Level 3: 4 to 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
      age3_q   <= '0;
      chan3_q  <= '0;
    end else begin
      valid3_q <= valid2_q[sel3];
      age3_q   <= age2_q[sel3];
      chan3_q  <= chan2_q[sel3];
    end
  end

  assign valid_o = valid3_q;
  assign chan_o  = chan3_q;
  assign age_o   = age3_q;

  `MSL_ASSERT_KNOWN(PickKnown, {valid_o, chan_o, age_o}, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Inputs as the winner saw them, three cycles back
  localparam int unsigned Depth = 3;

  logic [Depth-1:0][NumChannels-1:0]           valid_past_q;
  logic [Depth-1:0][NumChannels-1:0][AgeW-1:0] age_past_q;
  logic                                        beaten;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_past_q <= '0;
      age_past_q   <= '0;
    end else begin
      valid_past_q <= {valid_past_q[Depth-2:0], valid_i};
      age_past_q   <= {age_past_q[Depth-2:0], age_i};
    end
  end

  always_comb begin
    beaten = 1'b0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (valid_past_q[Depth-1][chan]) begin
        if ((age_past_q[Depth-1][chan] > age_o)
            || ((age_past_q[Depth-1][chan] == age_o) && (chan_t'(chan) < chan_o))) begin
          beaten = 1'b1;
        end
      end
    end
  end

  `MSL_ASSERT(PickWasCandidate, valid_o |-> valid_past_q[Depth-1][chan_o], clk_i, rst_ni)
  `MSL_ASSERT(PickIsOldest, valid_o |-> !beaten, clk_i, rst_ni)
  `MSL_ASSERT(PickNoneMissed, !valid_o |-> (valid_past_q[Depth-1] == '0), clk_i, rst_ni)
`endif

endmodule
