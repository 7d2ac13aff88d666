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
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      valid_i,
    input  disc_out_t work_i,
    input  settings_t settings_i,
    output logic      valid_o,
    output lock_out_t work_o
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
  lock_work_t [Latency-1:0] work_q;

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

  assign wake = !work_i.pass.open && !work_i.pass.first && (work_i.pass.gap >= EpochCountW'(2));

  always_ff @(posedge clk_i) begin
    work_q[0].disc               <= work_i;
    work_q[0].flags_next         <= work_i.pass.flags;
    work_q[0].flags_next.started <= 1'b1;
    if (work_i.pass.sync_apply) begin
      work_q[0].flags_next.synced <= 1'b1;
    end
    work_q[0].mode    <= wake ? LoopFll : work_i.pass.flags.mode;
    work_q[0].elapsed <= wake ? '0 : work_i.pass.epoch - work_i.rest.entry_epoch;
    if (wake) begin
      work_q[0].flags_next.mode       <= LoopFll;
      work_q[0].flags_next.wake       <= 1'b1;
      work_q[0].flags_next.pll_lock   <= 1'b0;
      work_q[0].disc.rest.pll_count   <= '0;
      work_q[0].disc.rest.entry_epoch <= work_i.pass.epoch;
    end
    work_q[0].update  <= !work_i.pass.open && work_i.pass.window_end;
    work_q[0].phi_abs <= work_i.phi[DiscW-1] ? -work_i.phi : work_i.phi;
    work_q[0].nu_abs  <= work_i.nu[DiscW-1] ? -work_i.nu : work_i.nu;
    work_q[0].mu_step <= 17'(work_i.cn0_ratio) - 17'(work_i.pass.flags.mu);
  end

  // Lock counters and C/N0
  lock_work_t              w1;
  logic                    fll_test;
  logic                    pll_test;
  logic                    fll_pass;
  logic                    pll_pass;
  logic       [CountW-1:0] fll_count;
  logic       [CountW-1:0] pll_count;
  logic                    pll_lock;

  // The settings ring delivers the register values a cycle after the record enters
  always_comb begin
    w1          = work_q[0];
    w1.settings = settings_i;
  end

  assign fll_test  = w1.update && w1.disc.nu_valid;
  assign pll_test  = w1.update && (w1.mode == LoopPll);
  assign fll_pass  = w1.nu_abs <= (DiscW'(w1.settings.profile.fll_threshold) << 7);
  assign pll_pass  = w1.phi_abs <= (DiscW'(w1.settings.profile.pll_threshold) << 7);
  assign fll_count = count_step(fll_pass, w1.disc.rest.fll_count, w1.settings.profile.count);
  assign pll_count = count_step(pll_pass, w1.disc.rest.pll_count, w1.settings.profile.count);
  assign pll_lock  = lock_step(pll_count, w1.settings.profile.count, w1.flags_next.pll_lock);

  always_ff @(posedge clk_i) begin
    work_q[1] <= w1;
    if (fll_test) begin
      work_q[1].disc.rest.fll_count <= fll_count;
      work_q[1].flags_next.fll_lock <= lock_step(
          fll_count, w1.settings.profile.count, w1.flags_next.fll_lock
      );
    end
    if (pll_test) begin
      work_q[1].disc.rest.pll_count <= pll_count;
      work_q[1].flags_next.pll_lock <= pll_lock;
    end
    work_q[1].loss <= pll_test && w1.flags_next.pll_lock && !pll_lock;
    if (!w1.disc.pass.open && w1.disc.cn0_valid) begin
      work_q[1].flags_next.mu_valid <= 1'b1;
      work_q[1].flags_next.mu <= w1.disc.pass.flags.mu_valid ? 16'($signed(
          17'(w1.disc.pass.flags.mu)
      ) + (w1.mu_step >>> w1.settings.profile.cn0_shift)) : w1.disc.cn0_ratio;
    end
  end

  // Handoff and loss of lock
  lock_work_t        w2;
  logic       [15:0] handoff;

  assign w2 = work_q[1];
  assign handoff = w2.flags_next.wake ? w2.settings.profile.handoff_wake
      : w2.settings.profile.handoff_start;

  always_ff @(posedge clk_i) begin
    work_q[2] <= w2;
    if (w2.update && (w2.mode == LoopFll) && (w2.elapsed >= handoff) && w2.flags_next.fll_lock)
    begin
      work_q[2].flags_next.mode     <= LoopPll;
      work_q[2].flags_next.pll_lock <= 1'b1;
      work_q[2].flags_next.wake     <= 1'b0;
      work_q[2].disc.rest.pll_count <= w2.settings.profile.count;
    end
    if (w2.loss) begin
      work_q[2].flags_next.mode       <= LoopFll;
      work_q[2].flags_next.wake       <= 1'b0;
      work_q[2].flags_next.fll_lock   <= 1'b0;
      work_q[2].disc.rest.fll_count   <= '0;
      work_q[2].disc.rest.entry_epoch <= w2.disc.pass.epoch;
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign work_o = '{
          settings: work_q[Latency-1].settings,
          rest: work_q[Latency-1].disc.rest,
          flags_next: work_q[Latency-1].flags_next,
          mode: work_q[Latency-1].mode,
          epoch: work_q[Latency-1].disc.pass.epoch,
          sync_apply: work_q[Latency-1].disc.pass.sync_apply,
          update: work_q[Latency-1].update,
          nu_valid: work_q[Latency-1].disc.nu_valid,
          loss: work_q[Latency-1].loss,
          tau: work_q[Latency-1].disc.tau,
          phi: work_q[Latency-1].disc.phi,
          nu: work_q[Latency-1].disc.nu,
          cn0_ratio: work_q[Latency-1].disc.cn0_ratio
      };

endmodule
