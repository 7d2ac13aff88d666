// Signed 17 x 17 multiply over two stages: two byte-sized partial products, then their sum
`include "msl_assert.svh"

module msl_loop_mul16 #(
    localparam int unsigned OperandW = 17,
    localparam int unsigned ProductW = 2 * OperandW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic signed [OperandW-1:0] a_i,
    input  logic signed [OperandW-1:0] b_i,
    output logic signed [ProductW-1:0] product_o
);

  localparam int unsigned LowW = 8;
  localparam int unsigned HighW = OperandW - LowW;
  localparam int unsigned PartW = OperandW + HighW;

  logic signed [PartW-1:0] low_q;
  logic signed [PartW-1:0] high_q;

  // Partial products
  always_ff @(posedge clk_i) begin
    low_q  <= PartW'($signed({1'b0, a_i[LowW-1:0]})) * PartW'(b_i);
    high_q <= PartW'($signed(a_i[OperandW-1:LowW])) * PartW'(b_i);
  end

  // Sum
  always_ff @(posedge clk_i) begin
    product_o <= (ProductW'(high_q) <<< LowW) + ProductW'(low_q);
  end

`ifndef SYNTHESIS
  logic signed [ProductW-1:0] reference_product;

  assign reference_product = ProductW'(a_i) * ProductW'(b_i);

  `MSL_ASSERT(ProductMatches, product_o == $past(reference_product, 2), clk_i, rst_ni)
`endif

endmodule
