// Propagation and rescale of a context, written from the power specification for the testbench
package tb_prop_ref_pkg;
  import msl_pkg::*;

  typedef logic [127:0] wide_t;

  function automatic logic [31:0] scale_code(logic [31:0] inc, logic [31:0] ratio);
    wide_t product;
    product = wide_t'(inc) * wide_t'(ratio) + (wide_t'(1) << 23);
    return product[55:24];
  endfunction

  function automatic logic [31:0] scale_carr(logic [31:0] inc, logic [31:0] ratio);
    longint product;
    product = longint'(signed'(inc)) * longint'({32'b0, ratio}) + (longint'(1) << 23);
    return 32'(product >>> 24);
  endfunction

  // New-start boundary rule after a wake
  function automatic logic start_boundary(code_phase_t phase, logic [31:0] inc, chip_t length);
    wide_t phase_end;
    phase_end = wide_t'({phase.chip, phase.frac}) + (wide_t'(inc) << 10);
    return phase_end >= (wide_t'(length) << 32);
  endfunction

  function automatic context_t wake(context_t ctx, int unsigned blocks, chip_t length,
                                    output logic has_epoch);
    context_t next;
    rates_t   rates;
    wide_t    samples;
    wide_t    total;
    wide_t    chips;
    wide_t    epochs;
    longint   carr;
    longint   carr_steps;
    rates.code_inc = ctx.rates_pending ? ctx.rates_next.code_inc : ctx.code_inc;
    rates.carr_inc = ctx.rates_pending ? ctx.rates_next.carr_inc : ctx.carr_inc;
    samples = wide_t'(blocks) << 10;
    total = wide_t'({ctx.code_phase.chip, ctx.code_phase.frac}) + wide_t'(rates.code_inc) * samples;
    chips = total >> 32;
    epochs = chips / wide_t'(length);
    carr_steps = longint'(signed'(rates.carr_inc)) * longint'(samples);
    carr = longint'({32'b0, ctx.carr_phase}) + carr_steps;

    next = '0;
    next.code_phase.chip = chip_t'(chips - epochs * wide_t'(length));
    next.code_phase.frac = total[31:0];
    next.code_inc = rates.code_inc;
    next.carr_inc = rates.carr_inc;
    next.carr_phase = carr[31:0];
    next.carr_cycles = ctx.carr_cycles + 32'(carr >>> 32);
    next.epoch_count = ctx.epoch_count + EpochCountW'(epochs);
    next.fresh = 1'b1;
    next.cfg = ctx.cfg;
    has_epoch = start_boundary(next.code_phase, next.code_inc, length);
    return next;
  endfunction

  function automatic context_t rescale(context_t ctx, logic dead_advance, rs_scale_t scale,
                                       chip_t length, output logic has_epoch);
    context_t        next;
    wide_t           phase;
    wide_t           period;
    wide_t           advance;
    longint          carr;
    logic     [31:0] inc_in_force;
    next          = ctx;
    next.code_inc = scale_code(ctx.code_inc, scale.inc_scale);
    next.carr_inc = scale_carr(ctx.carr_inc, scale.inc_scale);
    if (ctx.rates_pending) begin
      next.rates_next.code_inc = scale_code(ctx.rates_next.code_inc, scale.inc_scale);
      next.rates_next.carr_inc = scale_carr(ctx.rates_next.carr_inc, scale.inc_scale);
    end
    phase  = wide_t'({ctx.code_phase.chip, ctx.code_phase.frac});
    period = wide_t'(length) << 32;
    if (dead_advance) begin
      advance = (wide_t'(next.code_inc) * wide_t'(scale.dead)) >> 8;
      carr = longint'({32'b0, ctx.carr_phase})
          + ((longint'(signed'(next.carr_inc)) * longint'({32'b0, scale.dead})) >>> 8);
      next.carr_phase = carr[31:0];
      next.carr_cycles = ctx.carr_cycles + 32'(carr >>> 32);
      phase = phase + advance;
      if (phase >= period) begin
        phase              = phase - period;
        next.epoch_count   = ctx.epoch_count + 1'b1;
        next.late_behind   = ctx.late_behind + 1'b1;
        next.prompt_behind = 1'b1;
      end
    end
    next.code_phase.chip = chip_t'(phase >> 32);
    next.code_phase.frac = phase[31:0];
    inc_in_force = next.rates_pending ? next.rates_next.code_inc : next.code_inc;
    has_epoch = next.prompt_behind || (phase + wide_t'(inc_in_force) * wide_t'(1023) >= period);
    return next;
  endfunction

endpackage
