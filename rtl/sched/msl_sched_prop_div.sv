// Iterative restoring divider of the propagation unit
//
// A start loads the dividend into a shift register that the quotient shares. Each cycle takes
// StepsPerCycle dividend bits from the top, most significant first, and subtracts the divisor
// from the partial remainder when it fits, so the quotient fills in from the bottom. valid_o is
// high Cycles + 1 cycles after the start, and the result holds until the next start.
`include "msl_assert.svh"

module msl_sched_prop_div #(
    parameter  int unsigned DividendW     = 35,
    parameter  int unsigned DivisorW      = 10,
    parameter  int unsigned QuotientW     = 16,
    parameter  int unsigned StepsPerCycle = 1,
    localparam int unsigned Cycles        = (DividendW + StepsPerCycle - 1) / StepsPerCycle
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [ DivisorW-1:0] divisor_i,
    output logic                 valid_o,
    output logic [QuotientW-1:0] quotient_o,
    output logic [ DivisorW-1:0] remainder_o
);

  localparam int unsigned PaddedW = Cycles * StepsPerCycle;
  localparam int unsigned CountW = $clog2(Cycles + 1);

  logic [  CountW-1:0] count_q;
  logic                valid_q;
  logic [DivisorW-1:0] remainder_q;
  logic [ PaddedW-1:0] bits_q;
  logic [DivisorW-1:0] divisor_q;

  // Steps left and the one-cycle result strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      valid_q <= (count_q == CountW'(1));
      if (start_i) begin
        count_q <= CountW'(Cycles);
      end else if (count_q != '0) begin
        count_q <= count_q - CountW'(1);
      end
    end
  end

  // Compare and subtract
  logic [DivisorW-1:0] remainder_next;
  logic [ PaddedW-1:0] bits_next;

  always_comb begin
    logic [DivisorW:0] trial;
    remainder_next = remainder_q;
    bits_next      = bits_q;
    for (int step = 0; step < StepsPerCycle; step++) begin
      trial     = {remainder_next, bits_next[PaddedW-1]};
      bits_next = {bits_next[PaddedW-2:0], 1'b0};
      if (trial >= {1'b0, divisor_q}) begin
        remainder_next = DivisorW'(trial - {1'b0, divisor_q});
        bits_next[0]   = 1'b1;
      end else begin
        remainder_next = trial[DivisorW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      remainder_q <= '0;
      bits_q      <= PaddedW'(dividend_i);
      divisor_q   <= divisor_i;
    end else if (count_q != '0) begin
      remainder_q <= remainder_next;
      bits_q      <= bits_next;
    end
  end

  assign valid_o     = valid_q;
  assign quotient_o  = bits_q[QuotientW-1:0];
  assign remainder_o = remainder_q;

  `MSL_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `MSL_ASSERT(DivisorNonzero, start_i |-> divisor_i != '0, clk_i, rst_ni)
  `MSL_ASSERT(StartWhenIdle, start_i |-> count_q == '0, clk_i, rst_ni)

endmodule
