// AGC statistics over windows of ring words
//
// Each ring word is reduced to five small counts in one stage and added to the window
// totals in the next. When the window's last word is added we copy the totals out, bump
// the sequence number and restart from zero. A window length of zero holds counting, and
// a restart drops the words already counted, including one still in the first stage.
`include "msl_assert.svh"

module msl_fe_stats
  import msl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         word_strobe_i,
    input  ring_word_t                   word_i,
    input  logic        [AgcWindowW-1:0] window_i,
    input  logic                         restart_i,
    output agc_report_t                  report_o,
    output logic                         clk_req_o
);



  // Per-word counts
  agc_word_counts_t word_counts;

  always_comb begin
    word_counts = '0;
    for (int p = 0; p < PairsPerWord; p++) begin
      if (word_i.blank[p]) begin
        word_counts.blanked = word_counts.blanked + AgcWordCountW'(2);
      end else begin
        for (int s = 2 * p; s < 2 * p + 2; s++) begin
          word_counts.i_mag = word_counts.i_mag + AgcWordCountW'(word_i.slot[s].i_mag);
          word_counts.q_mag = word_counts.q_mag + AgcWordCountW'(word_i.slot[s].q_mag);
          word_counts.i_neg = word_counts.i_neg + AgcWordCountW'(word_i.slot[s].i_sign);
          word_counts.q_neg = word_counts.q_neg + AgcWordCountW'(word_i.slot[s].q_sign);
        end
      end
    end
  end

  logic             counting;
  logic             counts_valid_q;
  agc_word_counts_t counts_q;

  assign counting = window_i != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_valid_q <= 1'b0;
      counts_q       <= '0;
    end else begin
      counts_valid_q <= word_strobe_i && counting && !restart_i;
      if (word_strobe_i) begin
        counts_q <= word_counts;
      end
    end
  end

  // Window totals
  agc_stats_t                  totals_q;
  agc_stats_t                  totals_sum;
  logic       [AgcWindowW-1:0] words_q;
  logic                        last_word;
  agc_stats_t                  stats_q;
  logic       [   AgcSeqW-1:0] seq_q;
  logic                        done_q;

  assign totals_sum = '{
          i_mag: totals_q.i_mag + AgcCountW'(counts_q.i_mag),
          q_mag: totals_q.q_mag + AgcCountW'(counts_q.q_mag),
          i_neg: totals_q.i_neg + AgcCountW'(counts_q.i_neg),
          q_neg: totals_q.q_neg + AgcCountW'(counts_q.q_neg),
          blanked: totals_q.blanked + AgcCountW'(counts_q.blanked)
      };
  assign last_word = words_q >= window_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      totals_q <= '0;
      words_q  <= '0;
      stats_q  <= '0;
      seq_q    <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (restart_i) begin
        totals_q <= '0;
        words_q  <= '0;
      end else if (counts_valid_q && counting) begin
        if (last_word) begin
          totals_q <= '0;
          words_q  <= '0;
          stats_q  <= totals_sum;
          seq_q    <= seq_q + 1'b1;
          done_q   <= 1'b1;
        end else begin
          totals_q <= totals_sum;
          words_q  <= words_q + 1'b1;
        end
      end
    end
  end

  // We run on a gated clock, needed only while a word or a restart is under way
  assign clk_req_o      = word_strobe_i || counts_valid_q || done_q || restart_i;

  assign report_o.stats = stats_q;
  assign report_o.seq   = seq_q;
  assign report_o.done  = done_q;

  `MSL_ASSERT(WindowNotPassed, counting && !restart_i && $stable(window_i) |-> words_q < window_i,
              clk_i, rst_ni)
  `MSL_ASSERT(DonePulse, report_o.done |=> !report_o.done, clk_i, rst_ni)
  `MSL_ASSERT(SeqStepsWithDone, report_o.seq != $past(report_o.seq) |-> report_o.done, clk_i,
              rst_ni)
  `MSL_ASSERT(WordCountsBounded,
              counts_q.blanked + counts_q.i_mag <= AgcWordCountW'(SamplesPerWord), clk_i, rst_ni)

endmodule
