// Threshold test and hand-off arithmetic
//
// The threshold product, the carry of the code phase to the channel's start block and the bin
// frequency are each formed by shift and add, one add of at most 40 bits a cycle, because they
// run once per search. The half-chip count is folded modulo 2,046 by conditional subtraction
// from 2,046 x 2^21 down. Once the hand-off is offered an abort no longer stops it.
`include "msl_assert.svh"

module msl_acq_handoff
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic                           stop_i,
    input  peak_t                          peak_i,
    input  peak_t                          second_i,
    input  acq_cfg_t                       cfg_i,
    input  logic                [NcoW-1:0] dec_inc_i,
    input  sample_index_t                  snapshot_i,
    input  block_t                         write_block_i,
    output logic                           busy_o,
    output logic                           offered_o,
    output logic                           done_o,
    output logic                           found_o,
    output acq_handoff_status_t            status_o,
    output logic                           handoff_valid_o,
    input  logic                           handoff_ready_i,
    output acq_handoff_t                   handoff_o,
    input  logic                           handoff_done_i,
    input  logic                           handoff_refused_i
);

  localparam int unsigned ProductW = PowerW + ThresholdW;
  // The folded sum is the high word of the product plus the peak phase, so subtracting
  // HalfChips x 2^k for k = FoldSteps - 1 down to 0 leaves it below HalfChips
  localparam longint unsigned FoldMax = (64'd1 << NcoW) + 64'(HalfChips);
  localparam int unsigned FoldSteps = $clog2(FoldMax / 64'(HalfChips));
  localparam int unsigned FoldW = NcoW + 1;
  localparam int unsigned OffsetBitsW = BinsFieldW;
  // The multiply is the longest loop, one step per bit of Delta
  localparam int unsigned CountW = $clog2(NcoW + 1);
  localparam int unsigned BlockShift = $clog2(BlockSamples);

  handoff_state_e                   state_q;
  logic           [     CountW-1:0] count_q;
  logic           [   ProductW-1:0] product_q;
  logic           [ ThresholdW-1:0] multiplier_q;
  logic                             found_q;
  block_t                           block_q;
  logic           [       NcoW-1:0] delta_q;
  logic           [         NcoW:0] high_q;
  logic           [       NcoW-1:0] low_q;
  logic           [      FoldW-1:0] fold_q;
  logic           [       NcoW-1:0] freq_q;
  logic           [OffsetBitsW-1:0] offset_q;
  logic           [       NcoW-1:0] step_shift_q;
  logic                             handed_off_q;
  logic                             refused_q;
  logic                             done_q;

  logic           [   ProductW-1:0] peak_scaled;
  logic           [      FoldW-1:0] fold_limit;
  logic           [OffsetBitsW-1:0] bin_offset;
  logic           [         NcoW:0] multiply_sum;

  assign peak_scaled  = ProductW'(peak_i.value) << ThresholdFracW;
  assign fold_limit   = FoldW'(HalfChips) << count_q;
  assign bin_offset   = OffsetBitsW'(peak_i.bin) - (cfg_i.bin_count >> 1);
  assign multiply_sum = high_q + (delta_q[0] ? (NcoW + 1)'(dec_inc_i) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= HoIdle;
      count_q      <= '0;
      product_q    <= '0;
      multiplier_q <= '0;
      found_q      <= 1'b0;
      block_q      <= '0;
      delta_q      <= '0;
      high_q       <= '0;
      low_q        <= '0;
      fold_q       <= '0;
      freq_q       <= '0;
      offset_q     <= '0;
      step_shift_q <= '0;
      handed_off_q <= 1'b0;
      refused_q    <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (stop_i && (state_q != HoOffer) && (state_q != HoWait)) begin
        state_q <= HoIdle;
      end else begin
        unique case (state_q)
          HoIdle: begin
            if (start_i) begin
              product_q    <= '0;
              multiplier_q <= cfg_i.threshold;
              count_q      <= '0;
              found_q      <= 1'b0;
              handed_off_q <= 1'b0;
              refused_q    <= 1'b0;
              state_q      <= HoThreshold;
            end
          end

          // Second peak times the threshold, most significant multiplier bit first
          HoThreshold: begin
            product_q    <= (product_q << 1) +
                (multiplier_q[ThresholdW-1] ? ProductW'(second_i.value) : '0);
            multiplier_q <= multiplier_q << 1;
            count_q <= count_q + 1'b1;
            if (count_q == CountW'(ThresholdW - 1)) begin
              state_q <= HoCompare;
            end
          end

          HoCompare: begin
            found_q <= peak_scaled > product_q;
            if ((peak_scaled > product_q) && cfg_i.handoff) begin
              block_q <= write_block_i + 1'b1;
              state_q <= HoDelta;
            end else begin
              done_q  <= 1'b1;
              state_q <= HoIdle;
            end
          end

          HoDelta: begin
            delta_q <= {block_q[NcoW-BlockShift-1:0], BlockShift'(0)} - snapshot_i[NcoW-1:0];
            high_q  <= '0;
            count_q <= '0;
            state_q <= HoMultiply;
          end

          // Delta times dec_inc, least significant bit first into {high, low}
          HoMultiply: begin
            high_q  <= multiply_sum >> 1;
            low_q   <= {multiply_sum[0], low_q[NcoW-1:1]};
            delta_q <= delta_q >> 1;
            count_q <= count_q + 1'b1;
            if (count_q == CountW'(NcoW - 1)) begin
              state_q <= HoSum;
            end
          end

          HoSum: begin
            fold_q  <= FoldW'(high_q) + FoldW'(peak_i.phase);
            count_q <= CountW'(FoldSteps - 1);
            state_q <= HoFold;
          end

          HoFold: begin
            if (fold_q >= fold_limit) begin
              fold_q <= fold_q - fold_limit;
            end
            count_q <= count_q - 1'b1;
            if (count_q == '0) begin
              count_q      <= '0;
              freq_q       <= cfg_i.center_freq;
              offset_q     <= bin_offset;
              step_shift_q <= cfg_i.bin_step;
              state_q      <= HoFrequency;
            end
          end

          // Centre plus the signed bin offset times the step, lowest offset bit first
          HoFrequency: begin
            if (offset_q[0]) begin
              freq_q <= (count_q == CountW'(OffsetBitsW - 1)) ? freq_q - step_shift_q :
                  freq_q + step_shift_q;
            end
            offset_q     <= offset_q >> 1;
            step_shift_q <= step_shift_q << 1;
            count_q      <= count_q + 1'b1;
            if (count_q == CountW'(OffsetBitsW - 1)) begin
              state_q <= HoOffer;
            end
          end

          HoOffer: begin
            if (handoff_ready_i) begin
              state_q <= HoWait;
            end
          end

          HoWait: begin
            if (handoff_done_i) begin
              handed_off_q <= !handoff_refused_i;
              refused_q    <= handoff_refused_i;
              done_q       <= 1'b1;
              state_q      <= HoIdle;
            end
          end

          default: state_q <= HoIdle;
        endcase
      end
    end
  end

  // Hand-off payload
  always_comb begin
    handoff_o                 = '0;
    handoff_o.chan            = cfg_i.handoff_chan;
    handoff_o.code_cfg        = cfg_i.code;
    handoff_o.start_block     = block_q;
    handoff_o.code_phase.chip = chip_t'(fold_q >> 1);
    handoff_o.code_phase.frac = {fold_q[0], low_q[NcoW-1:1]};
    handoff_o.carr_freq       = freq_q;
    handoff_o.code_freq       = cfg_i.code_freq;
  end

  assign handoff_valid_o     = state_q == HoOffer;
  assign offered_o           = (state_q == HoOffer) || (state_q == HoWait);
  assign busy_o              = state_q != HoIdle;
  assign done_o              = done_q;
  assign found_o             = found_q;
  assign status_o.handed_off = handed_off_q;
  assign status_o.refused    = refused_q;
  assign status_o.block      = block_q;

  // Only the phase and bin of the peak and the value of the second peak are needed here
  logic unused_inputs;

  assign unused_inputs = ^{
    peak_i.valid,
    second_i.valid,
    second_i.phase,
    second_i.bin,
    cfg_i.bin_count[BinsFieldW-1],
    cfg_i.coherent,
    cfg_i.dwells,
    cfg_i.snapshot,
    cfg_i.requant,
    snapshot_i[SampleIndexW-1:NcoW],
    low_q[0]
  };

  `MSL_ASSERT_HANDSHAKE(Handoff, handoff_valid_o, handoff_ready_i, handoff_o, clk_i, rst_ni)
  `MSL_ASSERT(FoldDone, state_q == HoFrequency |-> fold_q < FoldW'(HalfChips), clk_i, rst_ni)
  `MSL_ASSERT(DoneOnlyWaiting, handoff_done_i |-> state_q == HoWait, clk_i, rst_ni)
  `MSL_ASSERT(WaitHeld, (state_q == HoWait) && !handoff_done_i |=> state_q == HoWait, clk_i, rst_ni)

endmodule
