// Pipelined restoring divider of the propagation unit
//
// Each stage takes StepsPerStage dividend bits, most significant first, and for each one
// subtracts the divisor from the partial remainder when it fits. Dividend and quotient share
// one shift register, so the quotient fills in from the bottom as the dividend bits leave
// the top. The divisor travels with its dividend and must not be zero.
`include "msl_assert.svh"

module msl_sched_prop_div #(
    parameter  int unsigned DividendW     = 35,
    parameter  int unsigned DivisorW      = 10,
    parameter  int unsigned QuotientW     = 16,
    parameter  int unsigned StepsPerStage = 3,
    localparam int unsigned Stages        = (DividendW + StepsPerStage - 1) / StepsPerStage
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [ DivisorW-1:0] divisor_i,
    output logic                 valid_o,
    output logic [QuotientW-1:0] quotient_o,
    output logic [ DivisorW-1:0] remainder_o,
    output logic [ DivisorW-1:0] divisor_o
);

  localparam int unsigned PaddedW = Stages * StepsPerStage;

  logic [  Stages-1:0] valid_q;
  logic [DivisorW-1:0] remainder_q[Stages];
  logic [ PaddedW-1:0] bits_q     [Stages];
  logic [DivisorW-1:0] divisor_q  [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    logic                valid_in;
    logic [DivisorW-1:0] remainder_in;
    logic [ PaddedW-1:0] bits_in;
    logic [DivisorW-1:0] divisor_in;
    logic [DivisorW-1:0] remainder_out;
    logic [ PaddedW-1:0] bits_out;

    if (s == 0) begin : g_first
      assign valid_in     = valid_i;
      assign remainder_in = '0;
      assign bits_in      = PaddedW'(dividend_i);
      assign divisor_in   = divisor_i;
    end else begin : g_next
      assign valid_in     = valid_q[s-1];
      assign remainder_in = remainder_q[s-1];
      assign bits_in      = bits_q[s-1];
      assign divisor_in   = divisor_q[s-1];
    end

    always_comb begin
      logic [DivisorW:0] trial;
      remainder_out = remainder_in;
      bits_out      = bits_in;
      for (int step = 0; step < StepsPerStage; step++) begin
        trial    = {remainder_out, bits_out[PaddedW-1]};
        bits_out = {bits_out[PaddedW-2:0], 1'b0};
        if (trial >= {1'b0, divisor_in}) begin
          remainder_out = DivisorW'(trial - {1'b0, divisor_in});
          bits_out[0]   = 1'b1;
        end else begin
          remainder_out = trial[DivisorW-1:0];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_in) begin
        remainder_q[s] <= remainder_out;
        bits_q[s]      <= bits_out;
        divisor_q[s]   <= divisor_in;
      end
    end
  end

  assign valid_o     = valid_q[Stages-1];
  assign quotient_o  = bits_q[Stages-1][QuotientW-1:0];
  assign remainder_o = remainder_q[Stages-1];
  assign divisor_o   = divisor_q[Stages-1];

  `MSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MSL_ASSERT(DivisorNonzero, valid_i |-> divisor_i != '0, clk_i, rst_ni)

endmodule
