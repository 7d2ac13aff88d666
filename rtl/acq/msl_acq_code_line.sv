// Code register and half-chip delay line of the correlators
//
// The code fill shifts 1,024 chips into the code register four at a time, chip 0 ending at bit
// 0. At the first sample of each group and bin the delay line is loaded so that stage j holds
// half chip 512p + j, and after every sample it moves down one stage while stage 511 takes the
// next half chip from a pointer into the code register.
`include "msl_assert.svh"

module msl_acq_code_line
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 fill_valid_i,
    input  logic [FillChips-1:0] fill_chips_i,
    input  logic                 load_i,
    input  logic [   GroupW-1:0] group_i,
    input  logic                 shift_i,
    output logic [  NumCorr-1:0] code_o
);

  // Load constants
  function automatic int unsigned load_chip(int unsigned group, int unsigned stage);
    int unsigned half;
    half = (NumCorr * group + stage) % HalfChips;
    return half / 2;
  endfunction

  function automatic int unsigned feed_half(int unsigned group);
    return (NumCorr * (group + 1)) % HalfChips;
  endfunction

  // Code register
  logic [CodeRegW-1:0] code_q;

  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      code_q <= {fill_chips_i, code_q[CodeRegW-1:FillChips]};
    end
  end

  // Delay line
  logic       [  NumCorr-1:0] line_q;
  logic       [  NumCorr-1:0] line_load;
  logic                       feed_q;
  half_chip_t                 pointer_q;
  logic       [NumGroups-1:0] feed_load;

  for (genvar j = 0; j < NumCorr; j++) begin : gen_load
    logic [NumGroups-1:0] choice;

    for (genvar p = 0; p < NumGroups; p++) begin : gen_group
      assign choice[p] = code_q[load_chip(p, j)];
    end

    assign line_load[j] = choice[group_i];
  end

  for (genvar p = 0; p < NumGroups; p++) begin : gen_feed
    assign feed_load[p] = code_q[feed_half(p)/2];
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      line_q <= line_load;
    end else if (shift_i) begin
      line_q <= {feed_q, line_q[NumCorr-1:1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q    <= 1'b0;
      pointer_q <= '0;
    end else if (load_i) begin
      feed_q    <= feed_load[group_i];
      pointer_q <= half_chip_t'((feed_half(0) + 1) % HalfChips);
      for (int p = 0; p < NumGroups; p++) begin
        if (group_i == GroupW'(p)) begin
          pointer_q <= half_chip_t'((feed_half(p) + 1) % HalfChips);
        end
      end
    end else if (shift_i) begin
      feed_q    <= code_q[pointer_q[HalfChipW-1:1]];
      pointer_q <= (pointer_q == half_chip_t'(HalfChips - 1)) ? '0 : pointer_q + 1'b1;
    end
  end

  assign code_o = line_q;

  `MSL_ASSERT(PointerInRange, pointer_q < half_chip_t'(HalfChips), clk_i, rst_ni)
  `MSL_ASSERT(NoFillWhileRunning, fill_valid_i |-> !shift_i && !load_i, clk_i, rst_ni)

endmodule
