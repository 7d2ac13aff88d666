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
    localparam int unsigned Latency = LockLatency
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

  // All three stages update one stage word in place, since records come a slot apart
  logic       [Latency-1:0] valid_q;
  logic       [Latency-1:0] at;
  lock_work_t               work_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign at = {valid_q[Latency-2:0], valid_i};

  // Wake and magnitudes
  logic wake;

  assign wake = !work_i.pass.open && !work_i.pass.first && (work_i.pass.gap >= EpochCountW'(2));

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
    w1          = work_q;
    w1.settings = settings_i;
  end

  assign fll_test  = w1.update && w1.disc.nu_valid;
  assign pll_test  = w1.update && (w1.mode == LoopPll);
  assign fll_pass  = w1.nu_abs <= (DiscW'(w1.settings.profile.fll_threshold) << 7);
  assign pll_pass  = w1.phi_abs <= (DiscW'(w1.settings.profile.pll_threshold) << 7);
  assign fll_count = count_step(fll_pass, w1.disc.rest.fll_count, w1.settings.profile.count);
  assign pll_count = count_step(pll_pass, w1.disc.rest.pll_count, w1.settings.profile.count);
  assign pll_lock  = lock_step(pll_count, w1.settings.profile.count, w1.flags_next.pll_lock);

  // Handoff and loss of lock
  lock_work_t        w2;
  logic       [15:0] handoff;

  assign w2 = work_q;
  assign handoff = w2.flags_next.wake ? w2.settings.profile.handoff_wake
      : w2.settings.profile.handoff_start;

  always_ff @(posedge clk_i) begin
    if (at[0]) begin
      work_q.disc               <= work_i;
      work_q.flags_next         <= work_i.pass.flags;
      work_q.flags_next.started <= 1'b1;
      if (work_i.pass.sync_apply) begin
        work_q.flags_next.synced <= 1'b1;
      end
      work_q.mode    <= wake ? LoopFll : work_i.pass.flags.mode;
      work_q.elapsed <= wake ? '0 : work_i.pass.epoch - work_i.rest.entry_epoch;
      if (wake) begin
        work_q.flags_next.mode       <= LoopFll;
        work_q.flags_next.wake       <= 1'b1;
        work_q.flags_next.pll_lock   <= 1'b0;
        work_q.disc.rest.pll_count   <= '0;
        work_q.disc.rest.entry_epoch <= work_i.pass.epoch;
      end
      work_q.update  <= !work_i.pass.open && work_i.pass.window_end;
      work_q.phi_abs <= work_i.phi[DiscW-1] ? -work_i.phi : work_i.phi;
      work_q.nu_abs  <= work_i.nu[DiscW-1] ? -work_i.nu : work_i.nu;
      work_q.mu_step <= 17'(work_i.cn0_ratio) - 17'(work_i.pass.flags.mu);
    end

    if (at[1]) begin
      work_q.settings <= settings_i;
      if (fll_test) begin
        work_q.disc.rest.fll_count <= fll_count;
        work_q.flags_next.fll_lock <= lock_step(
            fll_count, w1.settings.profile.count, w1.flags_next.fll_lock
        );
      end
      if (pll_test) begin
        work_q.disc.rest.pll_count <= pll_count;
        work_q.flags_next.pll_lock <= pll_lock;
      end
      work_q.loss <= pll_test && w1.flags_next.pll_lock && !pll_lock;
      if (!w1.disc.pass.open && w1.disc.cn0_valid) begin
        work_q.flags_next.mu_valid <= 1'b1;
        work_q.flags_next.mu <= w1.disc.pass.flags.mu_valid ? 16'($signed(
            17'(w1.disc.pass.flags.mu)
        ) + (w1.mu_step >>> w1.settings.profile.cn0_shift)) : w1.disc.cn0_ratio;
      end
    end

    if (at[2]) begin
      if (w2.update && (w2.mode == LoopFll) && (w2.elapsed >= handoff) && w2.flags_next.fll_lock)
      begin
        work_q.flags_next.mode     <= LoopPll;
        work_q.flags_next.pll_lock <= 1'b1;
        work_q.flags_next.wake     <= 1'b0;
        work_q.disc.rest.pll_count <= w2.settings.profile.count;
      end
      if (w2.loss) begin
        work_q.flags_next.mode       <= LoopFll;
        work_q.flags_next.wake       <= 1'b0;
        work_q.flags_next.fll_lock   <= 1'b0;
        work_q.disc.rest.fll_count   <= '0;
        work_q.disc.rest.entry_epoch <= w2.disc.pass.epoch;
      end
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign work_o = '{
          settings: work_q.settings,
          rest: work_q.disc.rest,
          flags_next: work_q.flags_next,
          mode: work_q.mode,
          epoch: work_q.disc.pass.epoch,
          sync_apply: work_q.disc.pass.sync_apply,
          update: work_q.update,
          nu_valid: work_q.disc.nu_valid,
          loss: work_q.loss,
          tau: work_q.disc.tau,
          phi: work_q.disc.phi,
          nu: work_q.disc.nu,
          cn0_ratio: work_q.disc.cn0_ratio
      };

endmodule
