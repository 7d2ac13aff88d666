// Unsigned 32 x 32 multiply with the full 64-bit product, six cycles from valid_i to valid_o
//
// The product is built from four 16 x 16 partial products, each split into two 8 x 16 products
// and summed in the next stage, and the partial products are then added one 32-bit word per
// stage, so no stage holds more than one multiplier level or one 32-bit add.
`include "msl_assert.svh"

module msl_rs_mul32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [63:0] product_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartW = ByteW + HalfW;
  localparam int unsigned Latency = 6;

  typedef logic [PartW-1:0] part_t;
  typedef logic [WordW-1:0] word_t;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Operands
  word_t a0_q;
  word_t b0_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a0_q <= a_i;
      b0_q <= b_i;
    end
  end

  // Byte by half-word products
  part_t part_low1_q [2][2];
  part_t part_high1_q[2][2];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          part_low1_q[i][j]  <= PartW'(a0_q[i*HalfW+:ByteW]) * PartW'(b0_q[j*HalfW+:HalfW]);
          part_high1_q[i][j] <= PartW'(a0_q[i*HalfW+ByteW+:ByteW]) * PartW'(b0_q[j*HalfW+:HalfW]);
        end
      end
    end
  end

  // Half-word partial products
  word_t partial2_q[2][2];

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          partial2_q[i][j] <= WordW'(part_low1_q[i][j]) + (WordW'(part_high1_q[i][j]) << ByteW);
        end
      end
    end
  end

  // Middle sum
  logic  [WordW:0] middle3_q;
  word_t           low3_q;
  word_t           high3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      middle3_q <= {1'b0, partial2_q[0][1]} + {1'b0, partial2_q[1][0]};
      low3_q    <= partial2_q[0][0];
      high3_q   <= partial2_q[1][1];
    end
  end

  // Low word
  logic  [WordW:0] low4_q;
  logic  [HalfW:0] middle_high4_q;
  word_t           high4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      low4_q         <= {1'b0, low3_q} + {1'b0, middle3_q[HalfW-1:0], HalfW'(0)};
      middle_high4_q <= middle3_q[WordW:HalfW];
      high4_q        <= high3_q;
    end
  end

  // High word
  word_t low5_q;
  word_t high5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      low5_q  <= low4_q[WordW-1:0];
      high5_q <= high4_q + WordW'(middle_high4_q) + WordW'(low4_q[WordW]);
    end
  end

  assign valid_o   = valid_q[Latency-1];
  assign product_o = {high5_q, low5_q};

  `MSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [2*WordW-1:0] reference_product;

  assign reference_product = {WordW'(0), a_i} * {WordW'(0), b_i};

  `MSL_ASSERT(ProductMatches, valid_o |-> product_o == $past(reference_product, Latency), clk_i,
              rst_ni)
`endif

endmodule
