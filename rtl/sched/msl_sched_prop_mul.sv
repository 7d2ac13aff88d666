// Pipelined 32 x 32 multiplier of the propagation unit
//
// The product is built from eight 8 x 16 partial products, summed into four 16 x 16 products and
// then into the 64-bit result, with at most one 32-bit add in any stage. A signed x is multiplied
// as unsigned and y is then taken off the high word, which gives the signed product modulo 2^64.
`include "msl_assert.svh"

module msl_sched_prop_mul
  import msl_sched_prop_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        signed_i,
    input  logic [31:0] x_i,
    input  logic [31:0] y_i,
    output logic [63:0] product_o
);

  localparam int unsigned OperandW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartW = ByteW + HalfW;
  localparam int unsigned Latency = PropMulLatency;

  typedef logic [PartW-1:0] part_t;
  typedef logic [OperandW-1:0] word_t;

  logic [Latency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  // Byte by half-word products
  part_t part_low1_q   [2][2];
  part_t part_high1_q  [2][2];
  word_t correction1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          part_low1_q[i][j]  <= PartW'(x_i[i*HalfW+:ByteW]) * PartW'(y_i[j*HalfW+:HalfW]);
          part_high1_q[i][j] <= PartW'(x_i[i*HalfW+ByteW+:ByteW]) * PartW'(y_i[j*HalfW+:HalfW]);
        end
      end
      correction1_q <= (signed_i && x_i[OperandW-1]) ? y_i : '0;
    end
  end

  // Half-word products
  word_t partial2_q    [2][2];
  word_t correction2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          partial2_q[i][j] <= OperandW'(part_low1_q[i][j]) + (OperandW'(part_high1_q[i][j]) << ByteW);
        end
      end
      correction2_q <= correction1_q;
    end
  end

  // Middle sum and corrected high word
  logic  [OperandW:0] middle3_q;
  word_t              low3_q;
  word_t              high3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      middle3_q <= {1'b0, partial2_q[0][1]} + {1'b0, partial2_q[1][0]};
      low3_q    <= partial2_q[0][0];
      high3_q   <= partial2_q[1][1] - correction2_q;
    end
  end

  // Low word with carry, high word without it
  logic  [OperandW:0] low4_q;
  word_t              high4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      low4_q  <= {1'b0, low3_q} + {1'b0, middle3_q[HalfW-1:0], HalfW'(0)};
      high4_q <= high3_q + OperandW'(middle3_q[OperandW:HalfW]);
    end
  end

  // Carry into the high word
  word_t low5_q;
  word_t high5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      low5_q  <= low4_q[OperandW-1:0];
      high5_q <= high4_q + OperandW'(low4_q[OperandW]);
    end
  end

  assign product_o = {high5_q, low5_q};

  `MSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [2*OperandW-1:0] reference_product;

  assign reference_product = (signed_i ? {{OperandW{x_i[OperandW-1]}}, x_i} : {OperandW'(0), x_i})
      * {OperandW'(0), y_i};

  `MSL_ASSERT(ProductMatches, valid_q[Latency] |-> product_o == $past(reference_product, Latency),
              clk_i, rst_ni)
`endif

endmodule
