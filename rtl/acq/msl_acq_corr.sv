// 512 complex correlators and their result bank
//
// Every correlator adds the rotated sample, negated where its delay-line chip is 1, into a
// 16-bit I and Q sum. At the last sample of a millisecond all sums move into the result bank
// in the same cycle and the next sample starts them again from zero. The drain then shifts the
// bank down one hypothesis a cycle and reads entry 0.
//
// CorrCount is the number of correlators built. The engine always has NumCorr; the place and
// route run builds a smaller bank through it, because each correlator is the same cell.
`include "msl_assert.svh"

module msl_acq_corr
  import msl_pkg::*;
  import msl_acq_pkg::*;
#(
    parameter int unsigned CorrCount = NumCorr
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic                  ms_first_i,
    input  logic                  ms_last_i,
    input  wipe_t                 ri_i,
    input  wipe_t                 rq_i,
    input  logic  [CorrCount-1:0] code_i,
    input  logic                  shift_i,
    output corr_t                 bank_i_o,
    output corr_t                 bank_q_o
);

  // Shared terms
  corr_t plus_i;
  corr_t plus_q;
  corr_t minus_i;
  corr_t minus_q;

  assign plus_i  = CorrW'(ri_i);
  assign plus_q  = CorrW'(rq_i);
  assign minus_i = -plus_i;
  assign minus_q = -plus_q;

  // Correlators
  corr_t [CorrCount-1:0] acc_i_q;
  corr_t [CorrCount-1:0] acc_q_q;
  corr_t [CorrCount-1:0] bank_i_q;
  corr_t [CorrCount-1:0] bank_q_q;

  for (genvar j = 0; j < CorrCount; j++) begin : gen_corr
    corr_t base_i;
    corr_t base_q;
    corr_t next_i;
    corr_t next_q;

    assign base_i = ms_first_i ? '0 : acc_i_q[j];
    assign base_q = ms_first_i ? '0 : acc_q_q[j];
    assign next_i = base_i + (code_i[j] ? minus_i : plus_i);
    assign next_q = base_q + (code_i[j] ? minus_q : plus_q);

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        acc_i_q[j] <= next_i;
        acc_q_q[j] <= next_q;
      end
    end

    // Result bank
    if (j < CorrCount - 1) begin : gen_shift
      always_ff @(posedge clk_i) begin
        if (valid_i && ms_last_i) begin
          bank_i_q[j] <= next_i;
          bank_q_q[j] <= next_q;
        end else if (shift_i) begin
          bank_i_q[j] <= bank_i_q[j+1];
          bank_q_q[j] <= bank_q_q[j+1];
        end
      end
    end else begin : gen_last
      always_ff @(posedge clk_i) begin
        if (valid_i && ms_last_i) begin
          bank_i_q[j] <= next_i;
          bank_q_q[j] <= next_q;
        end
      end
    end
  end

  assign bank_i_o = bank_i_q[0];
  assign bank_q_o = bank_q_q[0];

  // A dump never lands on a bank that is still draining
  `MSL_ASSERT(DumpNotWhileShifting, valid_i && ms_last_i |-> !shift_i, clk_i, rst_ni)
  `MSL_ASSERT(FirstBeforeLast, valid_i && ms_first_i |-> !ms_last_i, clk_i, rst_ni)

endmodule
