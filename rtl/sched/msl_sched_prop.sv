// Propagation and rescale arithmetic of the scheduler
//
// A wake moves a sleeping channel's phases forward by 1024 x blocks samples at the increments in
// force and resets the rest of the context as a new start would. A rescale scales the increments
// by the rate-switch ratio and advances the phases over the dead interval. We take one request
// at a time into a context register, run its products through one shared multiplier on a fixed
// step schedule, divide by the code length one quotient bit per cycle, and answer from the
// register.
`include "msl_assert.svh"

module msl_sched_prop
  import msl_pkg::*;
  import msl_sched_prop_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  prop_req_t req_i,
    input  chip_t     code_length_i,
    input  rs_scale_t scale_i,
    output logic      rsp_valid_o,
    output prop_rsp_t rsp_o
);

  localparam int unsigned StepW = 6;
  localparam int unsigned ScaleShift = 24;
  localparam int unsigned DeadShift = 8;
  localparam int unsigned AdvanceHighW = 2 * NcoW - DeadShift - PhaseFracW;
  localparam int unsigned ChipSumW = AdvanceHighW + 1;
  localparam int unsigned SpanW = ChipW + PhaseFracW;
  localparam int unsigned ReachW = ChipW + 2;
  localparam logic [NcoW-1:0] SpanFactor = NcoW'(BlockSamples - 1);

  // Wake schedule, in steps from the first cycle after the request was taken
  localparam int unsigned WakeCodeStep = PropMulLatency;
  localparam int unsigned WakeCarrStep = PropMulLatency + 1;
  localparam int unsigned WakeCyclesStep = PropMulLatency + 2;
  localparam int unsigned WakeResultStep = WakeCarrStep + PropDivCycles + 1;
  localparam int unsigned WakeLastStep = WakeResultStep + 1;

  // Rescale schedule: four products by R, then two by D and the boundary span
  localparam int unsigned ScaleFirstStep = PropMulLatency;
  localparam int unsigned AdvanceIssueStep = PropMulLatency + 1;
  localparam int unsigned SpanIssueStep = PropMulLatency + 3;
  localparam int unsigned AdvanceCodeStep = AdvanceIssueStep + PropMulLatency;
  localparam int unsigned AdvanceCarrStep = AdvanceCodeStep + 1;
  localparam int unsigned SpanStep = AdvanceCodeStep + 2;
  localparam int unsigned ReachStep = SpanStep + 1;
  localparam int unsigned RescaleEpochStep = SpanStep + 2;
  localparam int unsigned RescaleLastStep = SpanStep + 3;

  if (WakeLastStep >= 2 ** StepW) begin : g_step_check
    $error("msl_sched_prop needs a wider step counter");
  end

  // Request and step
  logic                       busy_q;
  logic     [      StepW-1:0] step_q;
  logic                       wake_q;
  logic                       advance_q;
  chan_t                      chan_q;
  gen_t                       gen_q;
  context_t                   ctx_q;
  chip_t                      length_q;
  logic     [PropBlocksW-1:0] blocks_q;
  logic     [   RsScaleW-1:0] scale_q;
  logic     [    RsDeadW-1:0] dead_q;
  logic                       accept;
  logic                       last_step;

  assign req_ready_o = !busy_q;
  assign accept      = req_valid_i && req_ready_o;
  assign last_step   = busy_q && (step_q == StepW'(wake_q ? WakeLastStep : RescaleLastStep));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (accept) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (last_step) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (busy_q) begin
      step_q <= step_q + StepW'(1);
    end
  end

  // Increments in force at the first sample of the channel's next block
  logic   wake_in;
  rates_t force_in;

  assign wake_in = (req_i.mode == PropWake);
  assign force_in = req_i.ctx.rates_pending ? req_i.ctx.rates_next : '{
          code_inc: req_i.ctx.code_inc,
          carr_inc: req_i.ctx.carr_inc
      };

  // Products
  logic              mul_valid;
  logic              mul_signed;
  logic [  NcoW-1:0] mul_a;
  logic [  NcoW-1:0] mul_b;
  logic              product_valid;
  logic [2*NcoW-1:0] product;
  logic [  NcoW-1:0] force_inc;
  logic [  NcoW-1:0] scaled;

  assign force_inc = ctx_q.rates_pending ? ctx_q.rates_next.code_inc : ctx_q.code_inc;

  always_comb begin
    mul_valid  = 1'b0;
    mul_signed = 1'b0;
    mul_a      = '0;
    mul_b      = wake_q ? NcoW'(blocks_q) : scale_q;
    if (busy_q) begin
      unique case (step_q)
        StepW'(0): begin
          mul_valid = 1'b1;
          mul_a     = ctx_q.code_inc;
        end
        StepW'(1): begin
          mul_valid  = 1'b1;
          mul_signed = 1'b1;
          mul_a      = ctx_q.carr_inc;
        end
        StepW'(2): begin
          mul_valid = !wake_q;
          mul_a     = ctx_q.rates_next.code_inc;
        end
        StepW'(3): begin
          mul_valid  = !wake_q;
          mul_signed = 1'b1;
          mul_a      = ctx_q.rates_next.carr_inc;
        end
        StepW'(AdvanceIssueStep): begin
          mul_valid = !wake_q;
          mul_a     = ctx_q.code_inc;
          mul_b     = dead_q;
        end
        StepW'(AdvanceIssueStep + 1): begin
          mul_valid  = !wake_q;
          mul_signed = 1'b1;
          mul_a      = ctx_q.carr_inc;
          mul_b      = dead_q;
        end
        StepW'(SpanIssueStep): begin
          mul_valid = !wake_q;
          mul_a     = force_inc;
          mul_b     = SpanFactor;
        end
        default: ;
      endcase
    end
  end

  msl_mul32 u_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (mul_valid),
      .a_signed_i(mul_signed),
      .a_i       (mul_a),
      .b_i       (mul_b),
      .valid_o   (product_valid),
      .product_o (product)
  );

  // Bit 23 of the product is the rounding half of (x x R + 2^23) >> 24
  assign scaled = product[ScaleShift+:NcoW] + NcoW'(product[ScaleShift-1]);

  // Skipped chips by the code length
  logic                      div_start;
  logic  [PropDividendW-1:0] dividend;
  logic                      div_valid;
  logic  [  EpochCountW-1:0] quotient;
  chip_t                     remainder;

  msl_sched_prop_div #(
      .DividendW    (PropDividendW),
      .DivisorW     (ChipW),
      .QuotientW    (EpochCountW),
      .StepsPerCycle(PropDivSteps)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (dividend),
      .divisor_i  (length_q),
      .valid_o    (div_valid),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // Datapath
  logic                     code_carry_q;
  logic [PropDividendW-1:0] code_high_q;
  logic                     carr_carry_q;
  logic [         NcoW-1:0] carr_high_q;
  logic [     ChipSumW-1:0] chip_sum_q;
  logic [        SpanW-1:0] span_q;
  logic                     reach_carry_q;
  logic                     has_epoch_q;
  logic                     wake_step;
  logic                     rescale_step;
  logic                     wrap;
  logic [       ReachW-1:0] wake_reach;
  logic [       ReachW-1:0] rescale_reach;

  assign wake_step = busy_q && wake_q;
  assign rescale_step = busy_q && !wake_q;
  assign div_start = wake_step && (step_q == StepW'(WakeCarrStep));
  assign dividend     = code_high_q + PropDividendW'(ctx_q.code_phase.chip)
      + PropDividendW'(code_carry_q);
  assign wrap = advance_q && (chip_sum_q >= ChipSumW'(length_q));
  assign wake_reach   = ReachW'(remainder) + ReachW'(ctx_q.code_inc[NcoW-1:PropIncLowW])
      + ReachW'(reach_carry_q);
  assign rescale_reach = ReachW'(ctx_q.code_phase.chip) + ReachW'(span_q[SpanW-1:PhaseFracW])
      + ReachW'(reach_carry_q);

  always_ff @(posedge clk_i) begin
    // Take the request
    if (accept) begin
      wake_q    <= wake_in;
      advance_q <= !wake_in && req_i.dead_advance;
      chan_q    <= req_i.chan;
      gen_q     <= req_i.gen;
      length_q  <= code_length_i;
      blocks_q  <= req_i.blocks;
      scale_q   <= scale_i.inc_scale;
      dead_q    <= (!wake_in && req_i.dead_advance) ? scale_i.dead : '0;
      if (wake_in) begin
        ctx_q             <= '0;
        ctx_q.code_phase  <= req_i.ctx.code_phase;
        ctx_q.code_inc    <= force_in.code_inc;
        ctx_q.carr_phase  <= req_i.ctx.carr_phase;
        ctx_q.carr_inc    <= force_in.carr_inc;
        ctx_q.carr_cycles <= req_i.ctx.carr_cycles;
        ctx_q.epoch_count <= req_i.ctx.epoch_count;
        ctx_q.cfg         <= req_i.ctx.cfg;
        ctx_q.fresh       <= 1'b1;
      end else begin
        ctx_q        <= req_i.ctx;
        ctx_q.reslew <= req_i.ctx.reslew || req_i.dead_advance;
      end
    end

    // Wake: T = P + code_inc x N and Q = carr_phase + carr_inc x N, low words first
    if (wake_step && (step_q == StepW'(WakeCodeStep))) begin
      {code_carry_q, ctx_q.code_phase.frac} <= {1'b0, ctx_q.code_phase.frac}
          + {1'b0, product[PropIncLowW-1:0], PropBlockShift'(0)};
      code_high_q <= product[PropIncLowW+:PropDividendW];
    end
    if (wake_step && (step_q == StepW'(WakeCarrStep))) begin
      {carr_carry_q, ctx_q.carr_phase} <= {1'b0, ctx_q.carr_phase}
          + {1'b0, product[PropIncLowW-1:0], PropBlockShift'(0)};
      carr_high_q <= product[PropIncLowW+:NcoW];
      reach_carry_q <= 1'((({1'b0, ctx_q.code_phase.frac}
          + {1'b0, ctx_q.code_inc[PropIncLowW-1:0], PropBlockShift'(0)}) >> PhaseFracW));
    end
    if ((wake_step && (step_q == StepW'(WakeCyclesStep)))
        || (rescale_step && (step_q == StepW'(SpanStep)))) begin
      ctx_q.carr_cycles <= ctx_q.carr_cycles + carr_high_q + NcoW'(carr_carry_q);
    end
    if (wake_step && (step_q == StepW'(WakeResultStep))) begin
      ctx_q.code_phase.chip <= remainder;
      ctx_q.epoch_count     <= ctx_q.epoch_count + quotient;
      has_epoch_q           <= (wake_reach >= ReachW'(length_q));
    end

    // Rescale: scaled increments, rates_next only when pending
    if (rescale_step && (step_q == StepW'(ScaleFirstStep))) begin
      ctx_q.code_inc <= scaled;
    end
    if (rescale_step && (step_q == StepW'(ScaleFirstStep + 1))) begin
      ctx_q.carr_inc <= scaled;
    end
    if (rescale_step && (step_q == StepW'(ScaleFirstStep + 2)) && ctx_q.rates_pending) begin
      ctx_q.rates_next.code_inc <= scaled;
    end
    if (rescale_step && (step_q == StepW'(ScaleFirstStep + 3)) && ctx_q.rates_pending) begin
      ctx_q.rates_next.carr_inc <= scaled;
    end

    // Rescale: phases advanced over the dead interval
    if (rescale_step && (step_q == StepW'(AdvanceCodeStep))) begin
      {code_carry_q, ctx_q.code_phase.frac} <= {1'b0, ctx_q.code_phase.frac}
          + {1'b0, product[DeadShift+:PhaseFracW]};
      code_high_q <= PropDividendW'(product[2*NcoW-1-:AdvanceHighW]);
    end
    if (rescale_step && (step_q == StepW'(AdvanceCarrStep))) begin
      {carr_carry_q, ctx_q.carr_phase} <= {1'b0, ctx_q.carr_phase}
          + {1'b0, product[DeadShift+:NcoW]};
      carr_high_q <= NcoW'($signed(product[2*NcoW-1-:AdvanceHighW]));
      chip_sum_q <= ChipSumW'(code_high_q) + ChipSumW'(ctx_q.code_phase.chip)
          + ChipSumW'(code_carry_q);
    end

    // Rescale: a prompt boundary inside the dead interval ends the epoch at the first sample
    if (rescale_step && (step_q == StepW'(SpanStep))) begin
      span_q <= product[SpanW-1:0];
      ctx_q.code_phase.chip  <= wrap ? ChipW'(chip_sum_q - ChipSumW'(length_q))
          : chip_sum_q[ChipW-1:0];
      ctx_q.epoch_count <= ctx_q.epoch_count + EpochCountW'(wrap);
      ctx_q.prompt_behind <= ctx_q.prompt_behind || wrap;
      ctx_q.late_behind <= 1'(ctx_q.late_behind + wrap);
    end

    // Rescale: next block holds a boundary at its first sample or at one of samples 1 to 1023
    if (rescale_step && (step_q == StepW'(ReachStep))) begin
      reach_carry_q <= 1'((({1'b0, ctx_q.code_phase.frac} + {1'b0, span_q[PhaseFracW-1:0]})
          >> PhaseFracW));
    end
    if (rescale_step && (step_q == StepW'(RescaleEpochStep))) begin
      has_epoch_q <= ctx_q.prompt_behind || (rescale_reach >= ReachW'(length_q));
    end
  end

  // Response
  assign rsp_valid_o = last_step;

  always_comb begin
    rsp_o.chan      = chan_q;
    rsp_o.gen       = gen_q;
    rsp_o.ctx       = ctx_q;
    rsp_o.has_epoch = has_epoch_q;
  end

  // Request checks
  `MSL_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(ReqKnown, accept |-> !$isunknown(req_i), clk_i, rst_ni)
  `MSL_ASSERT(LengthKnown, accept |-> !$isunknown(code_length_i) && code_length_i != '0, clk_i,
              rst_ni)
  `MSL_ASSERT(ScaleKnown, accept && req_i.mode == PropRescale |-> !$isunknown(scale_i), clk_i,
              rst_ni)
  `MSL_ASSERT(ReadyHeld, req_ready_o && !req_valid_i |=> req_ready_o, clk_i, rst_ni)

  // Result checks
  `MSL_ASSERT(
      AdvanceBelowHalfCode,
      rescale_step && advance_q && step_q == StepW'(AdvanceCodeStep) |-> product[2*NcoW-1:DeadShift+PhaseFracW-1] < (AdvanceHighW + 1)'(length_q),
      clk_i, rst_ni)
  `MSL_ASSERT(WrapFromLateCurrent,
              rescale_step && step_q == StepW'(SpanStep) && wrap |-> !ctx_q.late_behind, clk_i,
              rst_ni)

  // Products and the quotient arrive on the steps the schedule reads them
  logic product_step;

  assign product_step = (wake_step && (step_q inside {StepW'(WakeCodeStep), StepW'(WakeCarrStep)}))
      || (rescale_step && (step_q inside {StepW'(ScaleFirstStep), StepW'(ScaleFirstStep + 1),
      StepW'(ScaleFirstStep + 2), StepW'(ScaleFirstStep + 3), StepW'(AdvanceCodeStep),
      StepW'(AdvanceCarrStep), StepW'(SpanStep)}));

  `MSL_ASSERT(ProductOnStep, product_valid == product_step, clk_i, rst_ni)
  `MSL_ASSERT(QuotientOnStep, div_valid == (wake_step && step_q == StepW'(WakeResultStep)), clk_i,
              rst_ni)

endmodule
