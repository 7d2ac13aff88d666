// Scan of the maximum table: peak and second peak in one pass
//
// Phases are read in order, one a cycle. Besides the peak and the second-peak candidate we keep
// the largest entry of phases 0, 1 and 2 onwards up to three phases behind the current one, and a
// new peak takes the one of these that leaves out its own neighbourhood. Strict compares keep the
// lowest phase on ties.
`include "msl_assert.svh"

module msl_acq_scan
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic                       stop_i,
    output logic                       re_o,
    output logic       [HalfChipW-1:0] raddr_o,
    input  max_entry_t                 rdata_i,
    output logic                       busy_o,
    output logic                       done_o,
    output peak_t                      peak_o,
    output peak_t                      second_o
);

  localparam half_chip_t LastPhase = half_chip_t'(HalfChips - 1);

  // Read sequence
  logic       reading_q;
  half_chip_t addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      addr_q    <= '0;
    end else if (stop_i) begin
      reading_q <= 1'b0;
    end else if (start_i) begin
      reading_q <= 1'b1;
      addr_q    <= '0;
    end else if (reading_q) begin
      addr_q <= addr_q + 1'b1;
      if (addr_q == LastPhase) begin
        reading_q <= 1'b0;
      end
    end
  end

  assign re_o    = reading_q;
  assign raddr_o = addr_q;

  // Entry registered
  logic       read1_q;
  half_chip_t phase1_q;
  logic       valid2_q;
  peak_t      entry2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q  <= 1'b0;
      valid2_q <= 1'b0;
    end else if (stop_i) begin
      read1_q  <= 1'b0;
      valid2_q <= 1'b0;
    end else begin
      read1_q  <= reading_q;
      valid2_q <= read1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    phase1_q <= addr_q;
    entry2_q <= '{valid: 1'b1, value: rdata_i.value, phase: phase1_q, bin: rdata_i.bin};
  end

  // Peak and second peak
  peak_t            peak_q;
  peak_t            second_q;
  peak_t            lag1_q;
  peak_t            lag2_q;
  peak_t      [2:0] prefix_q;
  logic             new_peak;
  logic             far;
  half_chip_t       distance;
  peak_t            second_from_prefix;

  assign new_peak = !peak_q.valid || (entry2_q.value > peak_q.value);
  assign distance = entry2_q.phase - peak_q.phase;
  assign far      = (distance > half_chip_t'(2)) && (distance < half_chip_t'(HalfChips - 2));

  // Peaks at 2,044 and 2,045 also leave out phases 0 and 1 across the wrap. Later phases more
  // than two half chips from the peak then compete with it directly.
  always_comb begin
    second_from_prefix = prefix_q[0];
    if (entry2_q.phase == half_chip_t'(HalfChips - 2)) begin
      second_from_prefix = prefix_q[1];
    end else if (entry2_q.phase == LastPhase) begin
      second_from_prefix = prefix_q[2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q   <= '0;
      second_q <= '0;
      lag1_q   <= '0;
      lag2_q   <= '0;
      for (int k = 0; k < 3; k++) begin
        prefix_q[k] <= '0;
      end
    end else if (start_i) begin
      peak_q   <= '0;
      second_q <= '0;
      lag1_q   <= '0;
      lag2_q   <= '0;
      for (int k = 0; k < 3; k++) begin
        prefix_q[k] <= '0;
      end
    end else if (valid2_q) begin
      if (new_peak) begin
        peak_q   <= entry2_q;
        second_q <= second_from_prefix;
      end else if (far && (!second_q.valid || (entry2_q.value > second_q.value))) begin
        second_q <= entry2_q;
      end
      lag1_q <= entry2_q;
      lag2_q <= lag1_q;
      for (int k = 0; k < 3; k++) begin
        if (lag2_q.valid && (lag2_q.phase >= half_chip_t'(k)) &&
            (!prefix_q[k].valid || (lag2_q.value > prefix_q[k].value))) begin
          prefix_q[k] <= lag2_q;
        end
      end
    end
  end

  // Done after the last phase
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid2_q && !stop_i && (entry2_q.phase == LastPhase);
    end
  end

  assign done_o   = done_q;
  assign busy_o   = reading_q || read1_q || valid2_q;
  assign peak_o   = peak_q;
  assign second_o = second_q;

  `MSL_ASSERT(PeakAhead, valid2_q && peak_q.valid |-> entry2_q.phase > peak_q.phase, clk_i, rst_ni)
  logic unused_spare;

  assign unused_spare = ^rdata_i.spare;

  `MSL_ASSERT(SecondFound, done_o |-> second_q.valid, clk_i, rst_ni)

endmodule
