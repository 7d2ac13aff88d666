// Measurement wake window: the writer is within LatchLead samples of the latch sample or past it
`include "msl_assert.svh"

module msl_meas_wake
  import msl_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          enable_i,
    input  sample_index_t latch_sample_i,
    input  sample_index_t sample_index_i,
    output logic          near_o
);

  localparam int unsigned WordW = 32;
  localparam logic [WordW-1:0] LatchLead = WordW'(67_584);

  // Window start, low half first
  logic [WordW-1:0] start_low_q;
  logic             borrow_q;
  logic [WordW-1:0] latch_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_low_q  <= '0;
      borrow_q     <= 1'b0;
      latch_high_q <= '0;
    end else begin
      {borrow_q, start_low_q} <= {1'b0, latch_sample_i[WordW-1:0]} - {1'b0, LatchLead};
      latch_high_q            <= latch_sample_i[2*WordW-1:WordW];
    end
  end

  // A latch closer than LatchLead to sample 0 opens the window at once
  logic [WordW-1:0] start_high_q;
  logic [WordW-1:0] start_low_2q;
  logic             at_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_high_q <= '0;
      start_low_2q <= '0;
      at_zero_q    <= 1'b0;
    end else begin
      start_high_q <= latch_high_q - WordW'(borrow_q);
      start_low_2q <= start_low_q;
      at_zero_q    <= borrow_q && (latch_high_q == '0);
    end
  end

  // Writer against the window start, in halves
  logic high_greater_q;
  logic high_equal_q;
  logic low_reached_q;
  logic at_zero_2q;
  logic near_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_greater_q <= 1'b0;
      high_equal_q   <= 1'b0;
      low_reached_q  <= 1'b0;
      at_zero_2q     <= 1'b0;
      near_q         <= 1'b0;
    end else begin
      high_greater_q <= sample_index_i[2*WordW-1:WordW] > start_high_q;
      high_equal_q   <= sample_index_i[2*WordW-1:WordW] == start_high_q;
      low_reached_q  <= sample_index_i[WordW-1:0] >= start_low_2q;
      at_zero_2q     <= at_zero_q;
      near_q         <= at_zero_2q || high_greater_q || (high_equal_q && low_reached_q);
    end
  end

  assign near_o = enable_i && near_q;

endmodule
