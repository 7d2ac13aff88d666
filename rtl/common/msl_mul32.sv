// Pipelined 32 x 32 multiplier with the full 64-bit product, one operand pair per cycle
//
// The low half of a is multiplied in the first two stages and the high half in the next two, so
// no stage holds more than two 16 x 16 partial products, each built from two 8 x 16 products
// and summed a stage later. With a_signed_i set, a is two's complement and b is taken off the
// upper product word, which gives the signed product modulo 2^64. b is always unsigned.
`include "msl_assert.svh"

module msl_mul32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        a_signed_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [63:0] product_o
);

  localparam int unsigned Latency = 6;
  localparam int unsigned WordW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartW = ByteW + HalfW;
  localparam int unsigned SpanW = WordW + HalfW;

  typedef logic [PartW-1:0] part_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [SpanW-1:0] span_t;

  logic [Latency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  // Low half of a: byte by half-word products
  part_t low_part1_q [2][2];
  half_t a_high1_q;
  word_t b1_q;
  logic  negative1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          low_part1_q[i][j] <= PartW'(a_i[i*ByteW+:ByteW]) * PartW'(b_i[j*HalfW+:HalfW]);
        end
      end
      a_high1_q   <= a_i[WordW-1:HalfW];
      b1_q        <= b_i;
      negative1_q <= a_signed_i && a_i[WordW-1];
    end
  end

  // Low half summed, high half: byte by half-word products
  word_t low_product2_q[2];
  part_t high_part2_q  [2] [2];
  word_t b2_q;
  logic  negative2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int j = 0; j < 2; j++) begin
        low_product2_q[j] <= WordW'(low_part1_q[0][j]) + (WordW'(low_part1_q[1][j]) << ByteW);
        for (int i = 0; i < 2; i++) begin
          high_part2_q[i][j] <= PartW'(a_high1_q[i*ByteW+:ByteW]) * PartW'(b1_q[j*HalfW+:HalfW]);
        end
      end
      b2_q        <= b1_q;
      negative2_q <= negative1_q;
    end
  end

  // Low half times b, high half summed
  span_t low_span3_q;
  word_t high_product3_q[2];
  word_t correction3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      low_span3_q <= {
        low_product2_q[1] + WordW'(low_product2_q[0][WordW-1:HalfW]), low_product2_q[0][HalfW-1:0]
      };
      for (int j = 0; j < 2; j++) begin
        high_product3_q[j] <= WordW'(high_part2_q[0][j]) + (WordW'(high_part2_q[1][j]) << ByteW);
      end
      correction3_q <= negative2_q ? b2_q : '0;
    end
  end

  // High half times b, less b when a is negative
  span_t low_span4_q;
  span_t high_span4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      low_span4_q <= low_span3_q;
      high_span4_q <= {
        high_product3_q[1] + WordW'(high_product3_q[0][WordW-1:HalfW]) - correction3_q,
        high_product3_q[0][HalfW-1:0]
      };
    end
  end

  // Middle word with its carry
  logic  [WordW:0] middle5_q;
  half_t           low5_q;
  half_t           high5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      middle5_q <= {1'b0, low_span4_q[SpanW-1:HalfW]} + {1'b0, high_span4_q[WordW-1:0]};
      low5_q    <= low_span4_q[HalfW-1:0];
      high5_q   <= high_span4_q[SpanW-1:WordW];
    end
  end

  // Top word
  logic [2*WordW-1:0] product6_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      product6_q <= {high5_q + HalfW'(middle5_q[WordW]), middle5_q[WordW-1:0], low5_q};
    end
  end

  assign valid_o   = valid_q[Latency];
  assign product_o = product6_q;

  `MSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MSL_ASSERT(OperandsKnown, valid_i |-> !$isunknown({a_signed_i, a_i, b_i}), clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [2*WordW-1:0] reference_product;

  assign reference_product = (a_signed_i ? {{WordW{a_i[WordW-1]}}, a_i} : {WordW'(0), a_i})
      * {WordW'(0), b_i};

  `MSL_ASSERT(ProductMatches, valid_o |-> product_o == $past(reference_product, Latency), clk_i,
              rst_ni)
`endif

endmodule
