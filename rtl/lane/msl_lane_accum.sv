// Tap accumulators of the lane: split sums in, epoch dumps and records out.
// Each running sum is a 10-bit adder with an up/down counter above it that moves only
// on a carry or borrow. Early and prompt dumps wait for the late crossing, which posts
// the record, and the record flags travel with the prompt dump.
`include "msl_assert.svh"

module msl_lane_accum
  import msl_pkg::*;
#(
    localparam int unsigned NumTaps  = 3,
    localparam int unsigned WordSumW = 9
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // one word of split sums
    input  logic                                             valid_i,
    input  logic                                             first_i,
    input  context_t                                         ctx_i,
    input  logic signed [    NumTaps-1:0][1:0][WordSumW-1:0] before_i,
    input  logic signed [    NumTaps-1:0][1:0][WordSumW-1:0] after_i,
    input  logic        [    NumTaps-1:0]                    cross_i,
    input  logic                                             discard_i,
    input  logic        [EpochCountW-1:0]                    rec_epoch_i,
    input  track_cfg_t                                       cfg_after_i,
    input  logic                                             cfg_changed_i,
    input  logic                                             latch_here_i,
    input  logic                                             latch_before_boundary_i,
    input  chan_t                                            chan_i,
    input  gen_t                                             gen_i,
    // record
    output logic                                             rec_valid_o,
    output epoch_rec_t                                       rec_o,
    // state after the last word, for the write-back
    output context_t                                         state_o
);

  localparam int unsigned LowW = 10;
  localparam int unsigned HighW = AccW - LowW;

  typedef struct packed {
    logic [HighW-1:0] high;
    logic [LowW-1:0]  low;
  } split_acc_t;

  // Split accumulator: low adder, carry or borrow moves the counter above
  function automatic split_acc_t acc_add(split_acc_t acc, logic signed [WordSumW-1:0] value);
    logic signed [LowW+1:0] low_sum;
    split_acc_t             result;
    low_sum     = $signed({2'b00, acc.low}) + (LowW + 2)'(value);
    result.low  = low_sum[LowW-1:0];
    result.high = acc.high;
    if (low_sum[LowW+1]) begin
      result.high = acc.high - HighW'(1);
    end else if (low_sum[LowW]) begin
      result.high = acc.high + HighW'(1);
    end
    return result;
  endfunction

  split_acc_t acc_q               [NumTaps][2];
  split_acc_t sum_now             [NumTaps][2];
  split_acc_t acc_start           [NumTaps][2];
  iq_acc_t    early_dump_q;
  iq_acc_t    prompt_dump_q;
  track_cfg_t cfg_q;
  track_cfg_t dump_cfg_q;
  logic       cfg_changed_q;
  logic       dump_cfg_changed_q;
  logic       latch_pending_q;
  logic       latch_marker_q;
  logic       dump_latch_marker_q;

  // Running sums at the start of this word
  always_comb begin
    acc_start[TapEarly][0]  = ctx_i.acc.early.i;
    acc_start[TapEarly][1]  = ctx_i.acc.early.q;
    acc_start[TapPrompt][0] = ctx_i.acc.prompt.i;
    acc_start[TapPrompt][1] = ctx_i.acc.prompt.q;
    acc_start[TapLate][0]   = ctx_i.acc.late.i;
    acc_start[TapLate][1]   = ctx_i.acc.late.q;
    for (int t = 0; t < NumTaps; t++) begin
      for (int c = 0; c < 2; c++) begin
        sum_now[t][c] = acc_add(first_i ? acc_start[t][c] : acc_q[t][c], $signed(before_i[t][c]));
      end
    end
  end

  // Context fields that the front of the lane owns
  logic unused_ctx;
  assign unused_ctx = ^{ctx_i.code_phase, ctx_i.code_inc, ctx_i.carr_phase, ctx_i.carr_inc,
                        ctx_i.carr_cycles, ctx_i.lfsr1, ctx_i.lfsr2, ctx_i.fresh, ctx_i.reslew,
                        ctx_i.early_ahead, ctx_i.prompt_behind, ctx_i.late_behind,
                        ctx_i.late_discard, ctx_i.epoch_count, ctx_i.rates_pending,
                        ctx_i.rates_next, ctx_i.spare};

  // Flags of the current prompt epoch at word start
  track_cfg_t cfg_start;
  logic       changed_start;
  logic       marker_start;
  logic       pending_start;
  iq_acc_t    early_dump_start;
  iq_acc_t    prompt_dump_start;
  track_cfg_t dump_cfg_start;
  logic       dump_changed_start;
  logic       dump_marker_start;

  always_comb begin
    if (first_i) begin
      cfg_start          = ctx_i.cfg;
      changed_start      = ctx_i.cfg_changed;
      marker_start       = ctx_i.latch_marker;
      pending_start      = ctx_i.latch_pending;
      early_dump_start   = ctx_i.early_dump;
      prompt_dump_start  = ctx_i.prompt_dump;
      dump_cfg_start     = ctx_i.dump_cfg;
      dump_changed_start = ctx_i.dump_cfg_changed;
      dump_marker_start  = ctx_i.dump_latch_marker;
    end else begin
      cfg_start          = cfg_q;
      changed_start      = cfg_changed_q;
      marker_start       = latch_marker_q;
      pending_start      = latch_pending_q;
      early_dump_start   = early_dump_q;
      prompt_dump_start  = prompt_dump_q;
      dump_cfg_start     = dump_cfg_q;
      dump_changed_start = dump_cfg_changed_q;
      dump_marker_start  = dump_latch_marker_q;
    end
  end

  // Dumps of this word
  iq_acc_t early_dump_next;
  iq_acc_t prompt_dump_next;

  assign early_dump_next  = cross_i[TapEarly] ? {sum_now[TapEarly][0], sum_now[TapEarly][1]}
      : early_dump_start;
  assign prompt_dump_next = cross_i[TapPrompt] ? {sum_now[TapPrompt][0], sum_now[TapPrompt][1]}
      : prompt_dump_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTaps; t++) begin
        for (int c = 0; c < 2; c++) begin
          acc_q[t][c] <= '0;
        end
      end
      early_dump_q        <= '0;
      prompt_dump_q       <= '0;
      cfg_q               <= '0;
      dump_cfg_q          <= '0;
      cfg_changed_q       <= 1'b0;
      dump_cfg_changed_q  <= 1'b0;
      latch_pending_q     <= 1'b0;
      latch_marker_q      <= 1'b0;
      dump_latch_marker_q <= 1'b0;
      rec_valid_o         <= 1'b0;
      rec_o               <= '0;
    end else begin
      rec_valid_o <= 1'b0;
      if (valid_i) begin
        // Running sums
        for (int t = 0; t < NumTaps; t++) begin
          for (int c = 0; c < 2; c++) begin
            acc_q[t][c] <= cross_i[t] ? split_acc_t'(AccW'($signed(after_i[t][c]))) : sum_now[t][c];
          end
        end
        early_dump_q  <= early_dump_next;
        prompt_dump_q <= prompt_dump_next;

        // Prompt boundary moves the epoch flags into the dump
        if (cross_i[TapPrompt]) begin
          dump_cfg_q          <= cfg_start;
          dump_cfg_changed_q  <= changed_start;
          dump_latch_marker_q <= marker_start;
          cfg_q               <= cfg_after_i;
          cfg_changed_q       <= cfg_changed_i;
          latch_marker_q      <= pending_start || latch_before_boundary_i;
          latch_pending_q     <= latch_here_i && !latch_before_boundary_i;
        end else begin
          dump_cfg_q          <= dump_cfg_start;
          dump_cfg_changed_q  <= dump_changed_start;
          dump_latch_marker_q <= dump_marker_start;
          cfg_q               <= cfg_start;
          cfg_changed_q       <= changed_start;
          latch_marker_q      <= marker_start;
          latch_pending_q     <= pending_start || latch_here_i;
        end

        // Late crossing posts the record of the epoch it leaves
        if (cross_i[TapLate] && !discard_i) begin
          rec_valid_o        <= 1'b1;
          rec_o.chan         <= chan_i;
          rec_o.gen          <= gen_i;
          rec_o.epoch        <= rec_epoch_i;
          rec_o.acc.early    <= early_dump_next;
          rec_o.acc.prompt   <= prompt_dump_next;
          rec_o.acc.late     <= {sum_now[TapLate][0], sum_now[TapLate][1]};
          rec_o.cfg          <= cross_i[TapPrompt] ? cfg_start : dump_cfg_start;
          rec_o.cfg_changed  <= cross_i[TapPrompt] ? changed_start : dump_changed_start;
          rec_o.latch_marker <= cross_i[TapPrompt] ? marker_start : dump_marker_start;
        end
      end
    end
  end

  // Context image of the state held here
  always_comb begin
    state_o                   = '0;
    state_o.acc.early         = {acc_q[TapEarly][0], acc_q[TapEarly][1]};
    state_o.acc.prompt        = {acc_q[TapPrompt][0], acc_q[TapPrompt][1]};
    state_o.acc.late          = {acc_q[TapLate][0], acc_q[TapLate][1]};
    state_o.early_dump        = early_dump_q;
    state_o.prompt_dump       = prompt_dump_q;
    state_o.cfg               = cfg_q;
    state_o.dump_cfg          = dump_cfg_q;
    state_o.cfg_changed       = cfg_changed_q;
    state_o.dump_cfg_changed  = dump_cfg_changed_q;
    state_o.latch_pending     = latch_pending_q;
    state_o.latch_marker      = latch_marker_q;
    state_o.dump_latch_marker = dump_latch_marker_q;
  end

  `MSL_ASSERT(RecordIsStrobe, rec_valid_o |=> !rec_valid_o || $past(valid_i), clk_i, rst_ni)
  `MSL_ASSERT(FirstWordValid, first_i |-> valid_i, clk_i, rst_ni)

endmodule
