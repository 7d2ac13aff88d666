// Integrated clock gate, forced open in test mode
`include "msl_assert.svh"

module msl_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_mode_i,
    output logic clk_o
);

`ifdef MSL_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_mode_i),
      .GCLK(clk_o)
  );
`else
  logic en_latched;

  // Latch is open while the clock is low, so the enable cannot glitch the high phase
  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_mode_i;
    end
  end

  assign clk_o = clk_i && en_latched;
`endif

  `MSL_ASSERT_KNOWN(GateEnableKnown, en_i || test_mode_i, clk_i, 1'b1)

endmodule
