// Propagation and rescale arithmetic of the scheduler
//
// A wake moves a sleeping channel's phases forward by 1024 x blocks samples at the increments in
// force and resets the rest of the context as a new start would. A rescale scales the increments
// by the rate-switch ratio and advances the phases over the dead interval. Both run in one
// pipeline that takes a request every cycle and answers after Latency cycles, while the fields
// that are only passed on wait in delay rings.
`include "msl_assert.svh"

module msl_sched_prop
  import msl_pkg::*;
  import msl_sched_prop_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      sleep_i,
    input  logic      req_valid_i,
    input  prop_req_t req_i,
    input  chip_t     code_length_i,
    input  rs_scale_t scale_i,
    output logic      rsp_valid_o,
    output prop_rsp_t rsp_o
);

  // Division of the skipped chip count by the code length
  localparam int unsigned DividendW = 35;
  localparam int unsigned DivStepsPerStage = 4;
  localparam int unsigned DivStages = (DividendW + DivStepsPerStage - 1) / DivStepsPerStage;

  // Cycle in which each group of values is visible, counted from the request
  localparam int unsigned ProductCycle = 1 + PropMulLatency;
  localparam int unsigned ScaledCycle = ProductCycle + 1;
  localparam int unsigned DividendCycle = ProductCycle + 2;
  localparam int unsigned SpanCycle = ScaledCycle + 2;
  localparam int unsigned AdvanceCycle = ScaledCycle + PropMulLatency;
  localparam int unsigned FracCycle = AdvanceCycle + 1;
  localparam int unsigned RescaleCycle = AdvanceCycle + 4;
  localparam int unsigned ResultCycle = DividendCycle + DivStages;
  localparam int unsigned Latency = ResultCycle + 1;

  localparam int unsigned PhaseW = ChipW + PhaseFracW;
  localparam int unsigned ScaleShift = 24;
  localparam int unsigned DeadShift = 8;
  localparam int unsigned AdvanceHighW = 2 * NcoW - DeadShift - PhaseFracW;
  localparam int unsigned ChipSumW = AdvanceHighW + 1;
  localparam int unsigned ReachW = ChipW + 2;

  if (RescaleCycle >= ResultCycle) begin : g_latency_check
    $error("msl_sched_prop expects the wake divider to be the longer path");
  end

  logic [Latency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], req_valid_i};
    end
  end

  // Request decode
  logic        wake_in;
  rates_t      force_in;
  prop_keep_t  keep_in;
  prop_state_t state_in;

  assign wake_in = (req_i.mode == PropWake);
  assign force_in = req_i.ctx.rates_pending ? req_i.ctx.rates_next : '{
          code_inc: req_i.ctx.code_inc,
          carr_inc: req_i.ctx.carr_inc
      };

  always_comb begin
    keep_in       = '0;
    keep_in.chan  = req_i.chan;
    keep_in.gen   = req_i.gen;
    keep_in.mode  = req_i.mode;
    keep_in.cfg   = req_i.ctx.cfg;
    keep_in.fresh = 1'b1;
    keep_in.rates = force_in;
    if (!wake_in) begin
      keep_in.rates             = req_i.ctx.rates_next;
      keep_in.lfsr1             = req_i.ctx.lfsr1;
      keep_in.lfsr2             = req_i.ctx.lfsr2;
      keep_in.fresh             = req_i.ctx.fresh;
      keep_in.acc               = req_i.ctx.acc;
      keep_in.early_dump        = req_i.ctx.early_dump;
      keep_in.prompt_dump       = req_i.ctx.prompt_dump;
      keep_in.early_ahead       = req_i.ctx.early_ahead;
      keep_in.late_discard      = req_i.ctx.late_discard;
      keep_in.rates_pending     = req_i.ctx.rates_pending;
      keep_in.dump_cfg          = req_i.ctx.dump_cfg;
      keep_in.cfg_changed       = req_i.ctx.cfg_changed;
      keep_in.dump_cfg_changed  = req_i.ctx.dump_cfg_changed;
      keep_in.latch_pending     = req_i.ctx.latch_pending;
      keep_in.latch_marker      = req_i.ctx.latch_marker;
      keep_in.dump_latch_marker = req_i.ctx.dump_latch_marker;
      keep_in.spare             = req_i.ctx.spare;
    end
  end

  assign state_in = '{
          wake: wake_in,
          advance: !wake_in && req_i.dead_advance,
          rates_pending: req_i.ctx.rates_pending,
          code_phase: req_i.ctx.code_phase,
          carr_phase: req_i.ctx.carr_phase,
          carr_cycles: req_i.ctx.carr_cycles,
          epoch_count: req_i.ctx.epoch_count,
          prompt_behind: req_i.ctx.prompt_behind,
          late_behind: req_i.ctx.late_behind,
          length: code_length_i,
          dead: (!wake_in && req_i.dead_advance) ? scale_i.dead : '0,
          code_inc_low: force_in.code_inc[PropIncLowW-1:0]
      };

  // Untouched fields until the result
  prop_keep_t keep_out;
  logic       keep_valid;

  msl_sched_prop_delay #(
      .Width($bits(prop_keep_t)),
      .Depth(ResultCycle)
  ) u_keep_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .valid_i(req_valid_i),
      .data_i (keep_in),
      .valid_o(keep_valid),
      .data_o (keep_out)
  );

  // Operands
  prop_state_t            state1_q;
  logic        [NcoW-1:0] code_x1_q;
  logic        [NcoW-1:0] carr_x1_q;
  logic        [NcoW-1:0] next_code_x1_q;
  logic        [NcoW-1:0] next_carr_x1_q;
  logic        [    31:0] factor1_q;

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      state1_q       <= state_in;
      code_x1_q      <= wake_in ? force_in.code_inc : req_i.ctx.code_inc;
      carr_x1_q      <= wake_in ? force_in.carr_inc : req_i.ctx.carr_inc;
      next_code_x1_q <= req_i.ctx.rates_next.code_inc;
      next_carr_x1_q <= req_i.ctx.rates_next.carr_inc;
      factor1_q      <= wake_in ? 32'(req_i.blocks) : scale_i.inc_scale;
    end
  end

  // Increment times blocks or times the scale
  logic [2*NcoW-1:0] code_product;
  logic [2*NcoW-1:0] carr_product;
  logic [2*NcoW-1:0] next_code_product;
  logic [2*NcoW-1:0] next_carr_product;

  msl_sched_prop_mul u_code_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[1]),
      .signed_i (1'b0),
      .x_i      (code_x1_q),
      .y_i      (factor1_q),
      .product_o(code_product)
  );

  msl_sched_prop_mul u_carr_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[1]),
      .signed_i (1'b1),
      .x_i      (carr_x1_q),
      .y_i      (factor1_q),
      .product_o(carr_product)
  );

  msl_sched_prop_mul u_next_code_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[1] && !state1_q.wake),
      .signed_i (1'b0),
      .x_i      (next_code_x1_q),
      .y_i      (factor1_q),
      .product_o(next_code_product)
  );

  msl_sched_prop_mul u_next_carr_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[1] && !state1_q.wake),
      .signed_i (1'b1),
      .x_i      (next_carr_x1_q),
      .y_i      (factor1_q),
      .product_o(next_carr_product)
  );

  prop_state_t state6;
  logic        state6_valid;
  logic        wake6;
  logic        rescale6;

  msl_sched_prop_delay #(
      .Width($bits(prop_state_t)),
      .Depth(ProductCycle - 1)
  ) u_state_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .valid_i(valid_q[1]),
      .data_i (state1_q),
      .valid_o(state6_valid),
      .data_o (state6)
  );

  assign wake6    = valid_q[ProductCycle] && state6.wake;
  assign rescale6 = valid_q[ProductCycle] && !state6.wake;

  // Wake: low words of both phases
  logic                    wake7_q;
  logic  [   PhaseFracW:0] code_low7_q;
  logic  [         NcoW:0] carr_low7_q;
  logic  [  DividendW-1:0] code_high7_q;
  logic  [       NcoW-1:0] carr_high7_q;
  chip_t                   chip7_q;
  logic  [       NcoW-1:0] carr_cycles7_q;
  logic  [EpochCountW-1:0] epoch7_q;
  chip_t                   length7_q;
  logic  [PropIncLowW-1:0] inc_low7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake7_q <= 1'b0;
    end else begin
      wake7_q <= wake6;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wake6) begin
      code_low7_q <= {1'b0, state6.code_phase.frac}
          + {1'b0, code_product[PropIncLowW-1:0], PropBlockShift'(0)};
      carr_low7_q <= {1'b0, state6.carr_phase}
          + {1'b0, carr_product[PropIncLowW-1:0], PropBlockShift'(0)};
      code_high7_q <= code_product[PropIncLowW+:DividendW];
      carr_high7_q <= carr_product[PropIncLowW+:NcoW];
      chip7_q <= state6.code_phase.chip;
      carr_cycles7_q <= state6.carr_cycles;
      epoch7_q <= state6.epoch_count;
      length7_q <= state6.length;
      inc_low7_q <= state6.code_inc_low;
    end
  end

  // Wake: whole chips skipped, carrier cycles, and the carry of the boundary test
  logic                              wake8_q;
  logic              [DividendW-1:0] dividend8_q;
  chip_t                             length8_q;
  prop_wake_result_t                 wake_result8_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake8_q <= 1'b0;
    end else begin
      wake8_q <= wake7_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wake7_q) begin
      dividend8_q <= code_high7_q + DividendW'(chip7_q) + DividendW'(code_low7_q[PhaseFracW]);
      length8_q <= length7_q;
      wake_result8_q.code_frac <= code_low7_q[PhaseFracW-1:0];
      wake_result8_q.carr_phase <= carr_low7_q[NcoW-1:0];
      wake_result8_q.carr_cycles <= carr_cycles7_q + carr_high7_q + NcoW'(carr_low7_q[NcoW]);
      wake_result8_q.epoch_count <= epoch7_q;
      wake_result8_q.boundary_carry <= 1'((({1'b0, code_low7_q[PhaseFracW-1:0]}
          + {1'b0, inc_low7_q, PropBlockShift'(0)}) >> PhaseFracW));
    end
  end

  // Wake: epochs skipped and the chip within the code
  logic                    quotient_valid;
  logic  [EpochCountW-1:0] quotient;
  chip_t                   remainder;
  chip_t                   result_length;

  msl_sched_prop_div #(
      .DividendW    (DividendW),
      .DivisorW     (ChipW),
      .QuotientW    (EpochCountW),
      .StepsPerStage(DivStepsPerStage)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (wake8_q),
      .dividend_i (dividend8_q),
      .divisor_i  (length8_q),
      .valid_o    (quotient_valid),
      .quotient_o (quotient),
      .remainder_o(remainder),
      .divisor_o  (result_length)
  );

  prop_wake_result_t wake_result;
  logic              wake_result_valid;

  msl_sched_prop_delay #(
      .Width($bits(prop_wake_result_t)),
      .Depth(DivStages)
  ) u_wake_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .valid_i(wake8_q),
      .data_i (wake_result8_q),
      .valid_o(wake_result_valid),
      .data_o (wake_result)
  );

  // Rescale: scaled increments, rounded to nearest
  logic                 rescale7_q;
  rates_t               inc7_q;
  rates_t               next_inc7_q;
  logic                 pending7_q;
  logic   [RsDeadW-1:0] dead7_q;

  // Bit 23 of the product is the rounding half of (x x R + 2^23) >> 24
  function automatic logic [NcoW-1:0] scale_round(logic [NcoW:0] product_high);
    return product_high[NcoW:1] + NcoW'(product_high[0]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale7_q <= 1'b0;
    end else begin
      rescale7_q <= rescale6;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rescale6) begin
      inc7_q.code_inc      <= scale_round(code_product[ScaleShift-1+:NcoW+1]);
      inc7_q.carr_inc      <= scale_round(carr_product[ScaleShift-1+:NcoW+1]);
      next_inc7_q.code_inc <= scale_round(next_code_product[ScaleShift-1+:NcoW+1]);
      next_inc7_q.carr_inc <= scale_round(next_carr_product[ScaleShift-1+:NcoW+1]);
      pending7_q           <= state6.rates_pending;
      dead7_q              <= state6.dead;
    end
  end

  prop_rescale_state_t rescale_state6;
  prop_rescale_state_t rescale_state12;
  logic                rescale_state12_valid;

  assign rescale_state6 = '{
          code_phase: state6.code_phase,
          carr_phase: state6.carr_phase,
          carr_cycles: state6.carr_cycles,
          epoch_count: state6.epoch_count,
          prompt_behind: state6.prompt_behind,
          late_behind: state6.late_behind,
          length: state6.length,
          advance: state6.advance
      };

  msl_sched_prop_delay #(
      .Width($bits(prop_rescale_state_t)),
      .Depth(AdvanceCycle - ProductCycle)
  ) u_rescale_state_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .valid_i(rescale6),
      .data_i (rescale_state6),
      .valid_o(rescale_state12_valid),
      .data_o (rescale_state12)
  );

  rates_t scaled_out;
  rates_t next_scaled_out;
  logic   scaled_out_valid;

  msl_sched_prop_delay #(
      .Width(2 * $bits(rates_t)),
      .Depth(ResultCycle - ScaledCycle)
  ) u_scaled_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .valid_i(rescale7_q),
      .data_i ({inc7_q, next_inc7_q}),
      .valid_o(scaled_out_valid),
      .data_o ({scaled_out, next_scaled_out})
  );

  // Rescale: phase advance over the dead interval at the scaled in-use increments
  logic [2*NcoW-1:0] code_advance;
  logic [2*NcoW-1:0] carr_advance;

  msl_sched_prop_mul u_code_advance_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (rescale7_q),
      .signed_i (1'b0),
      .x_i      (inc7_q.code_inc),
      .y_i      (dead7_q),
      .product_o(code_advance)
  );

  msl_sched_prop_mul u_carr_advance_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (rescale7_q),
      .signed_i (1'b1),
      .x_i      (inc7_q.carr_inc),
      .y_i      (dead7_q),
      .product_o(carr_advance)
  );

  // Rescale: 1023 x the increment in force for the boundary test, in two halves
  logic               rescale8_q;
  logic  [    NcoW:0] span_low8_q;
  chip_t              span_top8_q;
  logic               rescale9_q;
  logic  [PhaseW-1:0] span9_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale8_q <= 1'b0;
      rescale9_q <= 1'b0;
    end else begin
      rescale8_q <= rescale7_q;
      rescale9_q <= rescale8_q;
    end
  end

  logic [NcoW-1:0] force_inc7;

  assign force_inc7 = pending7_q ? next_inc7_q.code_inc : inc7_q.code_inc;

  always_ff @(posedge clk_i) begin
    if (rescale7_q) begin
      span_low8_q <= {1'b0, force_inc7[PropIncLowW-1:0], PropBlockShift'(0)} - {1'b0, force_inc7};
      span_top8_q <= force_inc7[NcoW-1:PropIncLowW];
    end
    if (rescale8_q) begin
      span9_q <= {span_top8_q - chip_t'(span_low8_q[NcoW]), span_low8_q[NcoW-1:0]};
    end
  end

  logic [PhaseW-1:0] span13;
  logic              span13_valid;

  msl_sched_prop_delay #(
      .Width(PhaseW),
      .Depth(FracCycle - SpanCycle)
  ) u_span_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .valid_i(rescale9_q),
      .data_i (span9_q),
      .valid_o(span13_valid),
      .data_o (span13)
  );

  // Rescale: low words of both phases
  logic                     rescale13_q;
  logic  [    PhaseFracW:0] code_low13_q;
  logic  [          NcoW:0] carr_low13_q;
  logic  [AdvanceHighW-1:0] code_high13_q;
  logic  [        NcoW-1:0] carr_high13_q;
  chip_t                    chip13_q;
  logic  [        NcoW-1:0] carr_cycles13_q;
  logic  [ EpochCountW-1:0] epoch13_q;
  logic                     prompt_behind13_q;
  logic                     late_behind13_q;
  chip_t                    length13_q;
  logic                     advance13_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale13_q <= 1'b0;
    end else begin
      rescale13_q <= rescale_state12_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rescale_state12_valid) begin
      code_low13_q <= {1'b0, rescale_state12.code_phase.frac}
          + {1'b0, code_advance[DeadShift+:PhaseFracW]};
      carr_low13_q <= {1'b0, rescale_state12.carr_phase} + {1'b0, carr_advance[DeadShift+:NcoW]};
      code_high13_q <= code_advance[2*NcoW-1-:AdvanceHighW];
      carr_high13_q <= NcoW'($signed(carr_advance[2*NcoW-1-:AdvanceHighW]));
      chip13_q <= rescale_state12.code_phase.chip;
      carr_cycles13_q <= rescale_state12.carr_cycles;
      epoch13_q <= rescale_state12.epoch_count;
      prompt_behind13_q <= rescale_state12.prompt_behind;
      late_behind13_q <= rescale_state12.late_behind;
      length13_q <= rescale_state12.length;
      advance13_q <= rescale_state12.advance;
    end
  end

  // Rescale: whole chips, carrier cycles, and the carry of the boundary test
  logic                    rescale14_q;
  logic  [   ChipSumW-1:0] chip_sum14_q;
  logic  [ PhaseFracW-1:0] frac14_q;
  logic  [       NcoW-1:0] carr_phase14_q;
  logic  [       NcoW-1:0] carr_cycles14_q;
  logic  [EpochCountW-1:0] epoch_next14_q;
  logic                    reach_carry14_q;
  chip_t                   span_top14_q;
  logic  [EpochCountW-1:0] epoch14_q;
  logic                    prompt_behind14_q;
  logic                    late_behind14_q;
  chip_t                   length14_q;
  logic                    advance14_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale14_q <= 1'b0;
    end else begin
      rescale14_q <= rescale13_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rescale13_q) begin
      chip_sum14_q <= ChipSumW'(code_high13_q) + ChipSumW'(chip13_q)
          + ChipSumW'(code_low13_q[PhaseFracW]);
      frac14_q <= code_low13_q[PhaseFracW-1:0];
      carr_phase14_q <= carr_low13_q[NcoW-1:0];
      carr_cycles14_q <= carr_cycles13_q + carr_high13_q + NcoW'(carr_low13_q[NcoW]);
      epoch_next14_q <= epoch13_q + 1'b1;
      reach_carry14_q <= 1'((({1'b0, code_low13_q[PhaseFracW-1:0]}
          + {1'b0, span13[PhaseFracW-1:0]}) >> PhaseFracW));
      span_top14_q <= span13[PhaseW-1:PhaseFracW];
      epoch14_q <= epoch13_q;
      prompt_behind14_q <= prompt_behind13_q;
      late_behind14_q <= late_behind13_q;
      length14_q <= length13_q;
      advance14_q <= advance13_q;
    end
  end

  // Rescale: a prompt boundary inside the dead interval ends the epoch at the first sample
  logic                 wrap14;
  chip_t                chip_wrapped14;
  logic                 rescale15_q;
  prop_rescale_result_t result15_q;
  logic                 reach_carry15_q;
  chip_t                span_top15_q;
  chip_t                length15_q;

  assign wrap14         = advance14_q && (chip_sum14_q >= ChipSumW'(length14_q));
  assign chip_wrapped14 = ChipW'(chip_sum14_q - ChipSumW'(length14_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale15_q <= 1'b0;
    end else begin
      rescale15_q <= rescale14_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rescale14_q) begin
      result15_q.code_phase.chip <= wrap14 ? chip_wrapped14 : chip_sum14_q[ChipW-1:0];
      result15_q.code_phase.frac <= frac14_q;
      result15_q.carr_phase      <= carr_phase14_q;
      result15_q.carr_cycles     <= carr_cycles14_q;
      result15_q.epoch_count     <= wrap14 ? epoch_next14_q : epoch14_q;
      result15_q.prompt_behind   <= prompt_behind14_q || wrap14;
      result15_q.late_behind     <= late_behind14_q + wrap14;
      result15_q.has_epoch       <= 1'b0;
      reach_carry15_q            <= reach_carry14_q;
      span_top15_q               <= span_top14_q;
      length15_q                 <= length14_q;
    end
  end

  // Rescale: next block holds a boundary at its first sample or at one of samples 1 to 1023
  logic                              rescale16_q;
  prop_rescale_result_t              result16_q;
  logic                 [ReachW-1:0] reach15;

  assign reach15 = ReachW'(result15_q.code_phase.chip) + ReachW'(span_top15_q)
      + ReachW'(reach_carry15_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale16_q <= 1'b0;
    end else begin
      rescale16_q <= rescale15_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rescale15_q) begin
      result16_q           <= result15_q;
      result16_q.has_epoch <= result15_q.prompt_behind || (reach15 >= ReachW'(length15_q));
    end
  end

  prop_rescale_result_t rescale_result;
  logic                 rescale_result_valid;

  msl_sched_prop_delay #(
      .Width($bits(prop_rescale_result_t)),
      .Depth(ResultCycle - RescaleCycle)
  ) u_rescale_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .valid_i(rescale16_q),
      .data_i (result16_q),
      .valid_o(rescale_result_valid),
      .data_o (rescale_result)
  );

  // Response
  logic [ReachW-1:0] wake_reach;

  assign wake_reach = ReachW'(remainder) + ReachW'(keep_out.rates.code_inc[NcoW-1:PropIncLowW])
      + ReachW'(wake_result.boundary_carry);

  always_ff @(posedge clk_i) begin
    if (valid_q[ResultCycle]) begin
      rsp_o.chan                  <= keep_out.chan;
      rsp_o.gen                   <= keep_out.gen;
      rsp_o.ctx.lfsr1             <= keep_out.lfsr1;
      rsp_o.ctx.lfsr2             <= keep_out.lfsr2;
      rsp_o.ctx.fresh             <= keep_out.fresh;
      rsp_o.ctx.acc               <= keep_out.acc;
      rsp_o.ctx.early_dump        <= keep_out.early_dump;
      rsp_o.ctx.prompt_dump       <= keep_out.prompt_dump;
      rsp_o.ctx.early_ahead       <= keep_out.early_ahead;
      rsp_o.ctx.late_discard      <= keep_out.late_discard;
      rsp_o.ctx.rates_pending     <= keep_out.rates_pending;
      rsp_o.ctx.cfg               <= keep_out.cfg;
      rsp_o.ctx.dump_cfg          <= keep_out.dump_cfg;
      rsp_o.ctx.cfg_changed       <= keep_out.cfg_changed;
      rsp_o.ctx.dump_cfg_changed  <= keep_out.dump_cfg_changed;
      rsp_o.ctx.latch_pending     <= keep_out.latch_pending;
      rsp_o.ctx.latch_marker      <= keep_out.latch_marker;
      rsp_o.ctx.dump_latch_marker <= keep_out.dump_latch_marker;
      rsp_o.ctx.spare             <= keep_out.spare;
      if (keep_out.mode == PropWake) begin
        rsp_o.ctx.code_phase    <= '{chip: remainder, frac: wake_result.code_frac};
        rsp_o.ctx.code_inc      <= keep_out.rates.code_inc;
        rsp_o.ctx.carr_phase    <= wake_result.carr_phase;
        rsp_o.ctx.carr_inc      <= keep_out.rates.carr_inc;
        rsp_o.ctx.carr_cycles   <= wake_result.carr_cycles;
        rsp_o.ctx.prompt_behind <= 1'b0;
        rsp_o.ctx.late_behind   <= 1'b0;
        rsp_o.ctx.epoch_count   <= wake_result.epoch_count + quotient;
        rsp_o.ctx.rates_next    <= '0;
        rsp_o.has_epoch         <= (wake_reach >= ReachW'(result_length));
      end else begin
        rsp_o.ctx.code_phase    <= rescale_result.code_phase;
        rsp_o.ctx.code_inc      <= scaled_out.code_inc;
        rsp_o.ctx.carr_phase    <= rescale_result.carr_phase;
        rsp_o.ctx.carr_inc      <= scaled_out.carr_inc;
        rsp_o.ctx.carr_cycles   <= rescale_result.carr_cycles;
        rsp_o.ctx.prompt_behind <= rescale_result.prompt_behind;
        rsp_o.ctx.late_behind   <= rescale_result.late_behind;
        rsp_o.ctx.epoch_count   <= rescale_result.epoch_count;
        rsp_o.ctx.rates_next    <= keep_out.rates_pending ? next_scaled_out : keep_out.rates;
        rsp_o.has_epoch         <= rescale_result.has_epoch;
      end
    end
  end

  assign rsp_valid_o = valid_q[Latency];

  // Request checks
  `MSL_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(ReqKnown, req_valid_i |-> !$isunknown(req_i), clk_i, rst_ni)
  `MSL_ASSERT(LengthKnown, req_valid_i |-> !$isunknown(code_length_i) && code_length_i != '0,
              clk_i, rst_ni)
  `MSL_ASSERT(ScaleKnown, req_valid_i && req_i.mode == PropRescale |-> !$isunknown(scale_i), clk_i,
              rst_ni)

  // Result checks
  `MSL_ASSERT(
      AdvanceBelowHalfCode,
      rescale_state12_valid && rescale_state12.advance |-> code_advance[2*NcoW-1:DeadShift+PhaseFracW-1] < (2 * NcoW - DeadShift - PhaseFracW + 1)'(rescale_state12.length),
      clk_i, rst_ni)
  `MSL_ASSERT(WrapFromLateCurrent, rescale14_q && wrap14 |-> !late_behind14_q, clk_i, rst_ni)

  // Delay rings line up with the stage valids
  `MSL_ASSERT(KeepAligned, keep_valid == valid_q[ResultCycle], clk_i, rst_ni)
  `MSL_ASSERT(StateAligned, state6_valid == valid_q[ProductCycle], clk_i, rst_ni)
  `MSL_ASSERT(QuotientAligned, quotient_valid == wake_result_valid, clk_i, rst_ni)
  `MSL_ASSERT(WakeAligned, wake_result_valid == (keep_valid && keep_out.mode == PropWake), clk_i,
              rst_ni)
  `MSL_ASSERT(
      RescaleAligned,
      rescale_result_valid == scaled_out_valid && scaled_out_valid == (keep_valid && keep_out.mode == PropRescale),
      clk_i, rst_ni)
  `MSL_ASSERT(SpanAligned, span13_valid == rescale13_q, clk_i, rst_ni)

endmodule
