// Wake, lock detectors, C/N0 smoothing and the FLL-to-PLL mode changes of one record
//
// A record after an epoch gap puts the channel back in FLL before its window is filtered. At a
// window end the FLL and PLL up-down counters move, and then the handoff to PLL or a loss of PLL
// lock is decided, which applies from the next window on.
`include "msl_assert.svh"

module msl_loop_lock
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    localparam int unsigned Latency = 3
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  loop_work_t work_i,
    output logic       valid_o,
    output loop_work_t work_o
);

  function automatic logic [CountW-1:0] count_step(logic pass, logic [CountW-1:0] count,
                                                   logic [CountW-1:0] limit);
    if (pass) begin
      return (count >= limit) ? limit : count + 1'b1;
    end
    return (count == '0) ? '0 : count - 1'b1;
  endfunction

  function automatic logic lock_step(logic [CountW-1:0] count, logic [CountW-1:0] limit,
                                     logic lock);
    if (count == limit) begin
      return 1'b1;
    end else if (count == '0) begin
      return 1'b0;
    end
    return lock;
  endfunction

  logic       [Latency-1:0] valid_q;
  loop_work_t [Latency-1:0] work_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < Latency; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  // Wake and magnitudes
  logic wake;

  assign wake = !work_i.open && !work_i.first && (work_i.gap >= EpochCountW'(2));

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      work_q[0]                    <= work_i;
      work_q[0].flags_next         <= work_i.flags;
      work_q[0].flags_next.started <= 1'b1;
      if (work_i.sync_apply) begin
        work_q[0].flags_next.synced <= 1'b1;
      end
      work_q[0].wake_now <= wake;
      work_q[0].mode     <= wake ? LoopFll : work_i.flags.mode;
      work_q[0].elapsed  <= wake ? '0 : work_i.rec.epoch - work_i.next.entry_epoch;
      if (wake) begin
        work_q[0].flags_next.mode     <= LoopFll;
        work_q[0].flags_next.wake     <= 1'b1;
        work_q[0].flags_next.pll_lock <= 1'b0;
        work_q[0].next.pll_count      <= '0;
        work_q[0].next.entry_epoch    <= work_i.rec.epoch;
      end
      work_q[0].update  <= !work_i.open && work_i.window_end;
      work_q[0].phi_abs <= work_i.phi[DiscW-1] ? -work_i.phi : work_i.phi;
      work_q[0].nu_abs  <= work_i.nu[DiscW-1] ? -work_i.nu : work_i.nu;
      work_q[0].mu_step <= 17'(work_i.cn0_ratio) - 17'(work_i.flags.mu);
    end
  end

  // Lock counters and C/N0
  loop_work_t              w1;
  logic                    fll_test;
  logic                    pll_test;
  logic                    fll_pass;
  logic                    pll_pass;
  logic       [CountW-1:0] fll_count;
  logic       [CountW-1:0] pll_count;
  logic                    pll_lock;

  assign w1        = work_q[0];
  assign fll_test  = w1.update && w1.nu_valid;
  assign pll_test  = w1.update && (w1.mode == LoopPll);
  assign fll_pass  = w1.nu_abs <= (DiscW'(w1.profile.fll_threshold) << 7);
  assign pll_pass  = w1.phi_abs <= (DiscW'(w1.profile.pll_threshold) << 7);
  assign fll_count = count_step(fll_pass, w1.next.fll_count, w1.profile.count);
  assign pll_count = count_step(pll_pass, w1.next.pll_count, w1.profile.count);
  assign pll_lock  = lock_step(pll_count, w1.profile.count, w1.flags_next.pll_lock);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      work_q[1] <= w1;
      if (fll_test) begin
        work_q[1].next.fll_count <= fll_count;
        work_q[1].flags_next.fll_lock <= lock_step(
            fll_count, w1.profile.count, w1.flags_next.fll_lock
        );
      end
      if (pll_test) begin
        work_q[1].next.pll_count      <= pll_count;
        work_q[1].flags_next.pll_lock <= pll_lock;
      end
      work_q[1].loss <= pll_test && w1.flags_next.pll_lock && !pll_lock;
      if (!w1.open && w1.cn0_valid) begin
        work_q[1].flags_next.mu_valid <= 1'b1;
        work_q[1].flags_next.mu <= w1.flags.mu_valid ? 16'($signed(
            17'(w1.flags.mu)
        ) + (w1.mu_step >>> w1.profile.cn0_shift)) : w1.cn0_ratio;
      end
    end
  end

  // Handoff and loss of lock
  loop_work_t        w2;
  logic       [15:0] handoff;

  assign w2      = work_q[1];
  assign handoff = w2.flags_next.wake ? w2.profile.handoff_wake : w2.profile.handoff_start;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      work_q[2] <= w2;
      if (w2.update && (w2.mode == LoopFll) && (w2.elapsed >= handoff) && w2.flags_next.fll_lock)
      begin
        work_q[2].flags_next.mode     <= LoopPll;
        work_q[2].flags_next.pll_lock <= 1'b1;
        work_q[2].flags_next.wake     <= 1'b0;
        work_q[2].next.pll_count      <= w2.profile.count;
      end
      if (w2.loss) begin
        work_q[2].flags_next.mode     <= LoopFll;
        work_q[2].flags_next.wake     <= 1'b0;
        work_q[2].flags_next.fll_lock <= 1'b0;
        work_q[2].next.fll_count      <= '0;
        work_q[2].next.entry_epoch    <= w2.rec.epoch;
      end
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign work_o  = work_q[Latency-1];

endmodule
