// Rate multiplier of the loop engine
//
// We compute (freq * FE_RATE_K + 2^27) >> 28 and keep the low 32 bits, for an unsigned code
// frequency or a signed carrier frequency. With scale_i the rounding is at bit 24 instead, which
// gives the increment scale of a rate switch, (inc * R + 2^23) >> 24. The 32 x 32 product is built from four 16 x 16 partial
// products, each split into two 8 x 16 products and summed in the next stage, so every stage holds
// at most one multiplier level or one 32-bit add. A signed operand is multiplied as unsigned and
// the high word is then corrected by subtracting FE_RATE_K.
`include "msl_assert.svh"

module msl_loop_rate_mul
  import msl_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  logic [TagW-1:0] tag_i,
    input  logic            signed_i,
    input  logic            scale_i,
    input  logic [    31:0] freq_i,
    input  logic [    31:0] rate_k_i,
    output logic            valid_o,
    output logic [TagW-1:0] tag_o,
    output logic [NcoW-1:0] inc_o
);

  localparam int unsigned OperandW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartW = ByteW + HalfW;
  localparam int unsigned RoundShift = 28;
  localparam int unsigned ScaleShift = 24;
  localparam int unsigned Latency = msl_loop_pkg::RateMulLatency;
  localparam logic [OperandW-1:0] RoundBias = OperandW'(1) << (RoundShift - 1);
  localparam logic [OperandW-1:0] ScaleBias = OperandW'(1) << (ScaleShift - 1);

  typedef logic [PartW-1:0] part_t;
  typedef logic [OperandW-1:0] word_t;

  // Tag and rounding choice beside the stages
  logic [Latency-1:0][TagW-1:0] tag_q;
  logic [Latency-2:0]           scale_q;

  always_ff @(posedge clk_i) begin
    tag_q   <= {tag_q[Latency-2:0], tag_i};
    scale_q <= {scale_q[Latency-3:0], scale_i};
  end

  // Operands
  logic  valid0_q;
  word_t freq0_q;
  word_t rate_k0_q;
  word_t correction0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
    end else begin
      valid0_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      freq0_q       <= freq_i;
      rate_k0_q     <= rate_k_i;
      correction0_q <= (signed_i && freq_i[OperandW-1]) ? -rate_k_i : '0;
    end
  end

  // Byte by half-word products
  logic  valid1_q;
  part_t part_low1_q   [2][2];
  part_t part_high1_q  [2][2];
  word_t correction1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid0_q) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          part_low1_q[i][j] <= PartW'(freq0_q[i*HalfW+:ByteW]) * PartW'(rate_k0_q[j*HalfW+:HalfW]);
          part_high1_q[i][j] <= PartW'(freq0_q[i*HalfW+ByteW+:ByteW])
              * PartW'(rate_k0_q[j*HalfW+:HalfW]);
        end
      end
      correction1_q <= correction0_q;
    end
  end

  // Half-word partial products
  logic  valid2_q;
  word_t partial2_q    [2][2];
  word_t correction2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          partial2_q[i][j] <= OperandW'(part_low1_q[i][j])
              + (OperandW'(part_high1_q[i][j]) << ByteW);
        end
      end
      correction2_q <= correction1_q;
    end
  end

  // Middle sum and rounding bias
  logic               valid3_q;
  logic  [OperandW:0] middle3_q;
  logic  [OperandW:0] low3_q;
  word_t              high3_q;
  word_t              correction3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      middle3_q     <= {1'b0, partial2_q[0][1]} + {1'b0, partial2_q[1][0]};
      low3_q        <= {1'b0, partial2_q[0][0]} + {1'b0, scale_q[2] ? ScaleBias : RoundBias};
      high3_q       <= partial2_q[1][1];
      correction3_q <= correction2_q;
    end
  end

  // Low word and corrected high word
  logic               valid4_q;
  logic  [OperandW:0] low4_q;
  word_t              high4_q;
  logic  [   HalfW:0] middle_high4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      low4_q         <= {1'b0, low3_q[OperandW-1:0]} + {1'b0, middle3_q[HalfW-1:0], HalfW'(0)};
      high4_q        <= high3_q + correction3_q;
      middle_high4_q <= middle3_q[OperandW:HalfW] + (HalfW + 1)'(low3_q[OperandW]);
    end
  end

  // High word
  logic                  valid5_q;
  logic [      NcoW-1:0] inc5_q;
  logic [RoundShift-1:0] high_sum;

  assign high_sum = RoundShift'(high4_q + OperandW'(middle_high4_q) + OperandW'(low4_q[OperandW]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      inc5_q <= scale_q[4] ? {high_sum[ScaleShift-1:0], low4_q[OperandW-1:ScaleShift]}
          : {high_sum[RoundShift-1:0], low4_q[OperandW-1:RoundShift]};
    end
  end

  assign valid_o = valid5_q;
  assign tag_o   = tag_q[Latency-1];
  assign inc_o   = inc5_q;

  `MSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Plain 64-bit product for the result check
  logic [2*OperandW-1:0] reference_product;
  logic [      NcoW-1:0] reference_inc;

  assign reference_product = (signed_i ? {{OperandW{freq_i[OperandW-1]}}, freq_i}
                                       : {OperandW'(0), freq_i}) * {OperandW'(0), rate_k_i}
      + (2 * OperandW)'(scale_i ? ScaleBias : RoundBias);
  assign reference_inc = NcoW'(reference_product >> (scale_i ? ScaleShift : RoundShift));

  `MSL_ASSERT(ResultMatches, valid_o |-> inc_o == $past(reference_inc, Latency), clk_i, rst_ni)
`endif

endmodule
