// Propagation unit against the C++ reference, random and directed requests
`timescale 1ns / 1ps

module tb_msl_sched_prop;
  import msl_pkg::*;

  // Cycles from the request to the response, from doc/design/propagation.rst
  localparam int unsigned WakeLatency = 45;
  localparam int unsigned RescaleLatency = 19;
  localparam int unsigned MaxBlocks = (1 << PropBlocksW) - 1;

  import "DPI-C" function void prop_seed(input int seed);
  import "DPI-C" function longint prop_rand();
  import "DPI-C" function void prop_wake_ref(
    input  int chip,
    input  int frac,
    input  int code_inc,
    input  int carr_phase,
    input  int carr_inc,
    input  int carr_cycles,
    input  int epoch,
    input  int rates_pending,
    input  int next_code,
    input  int next_carr,
    input  int blocks,
    input  int length,
    output int chip_o,
    output int frac_o,
    output int code_inc_o,
    output int carr_phase_o,
    output int carr_inc_o,
    output int carr_cycles_o,
    output int epoch_o,
    output int has_epoch_o
  );
  import "DPI-C" function void prop_rescale_ref(
    input  int chip,
    input  int frac,
    input  int code_inc,
    input  int carr_phase,
    input  int carr_inc,
    input  int carr_cycles,
    input  int epoch,
    input  int prompt_behind,
    input  int late_behind,
    input  int rates_pending,
    input  int next_code,
    input  int next_carr,
    input  int length,
    input  int scale,
    input  int dead,
    input  int advance,
    output int chip_o,
    output int frac_o,
    output int code_inc_o,
    output int carr_phase_o,
    output int carr_inc_o,
    output int carr_cycles_o,
    output int epoch_o,
    output int prompt_behind_o,
    output int late_behind_o,
    output int next_code_o,
    output int next_carr_o,
    output int has_epoch_o,
    output int wrap_o,
    output int advance_ok_o
  );

  logic      clk;
  logic      rst_n;
  logic      req_valid;
  logic      req_ready;
  prop_req_t req;
  chip_t     code_length;
  rs_scale_t scale;
  logic      rsp_valid;
  prop_rsp_t rsp;

  msl_sched_prop dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .code_length_i(code_length),
      .scale_i      (scale),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef struct {
    longint    due;
    prop_rsp_t rsp;
    prop_req_t req;
  } expect_t;

  expect_t expected    [$];
  longint  cycle;
  int      passed;
  int      failed;
  int      issued;
  int      dropped;
  int      wraps;
  int      wake_epochs;
  int      held;
  int      case_hits   [string];

  function automatic longint unsigned rand64();
    return longint'(prop_rand());
  endfunction

  function automatic int unsigned rand32();
    return int'(prop_rand());
  endfunction

  function automatic int unsigned below(int unsigned n);
    return int'(rand64() % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // Value with a random number of significant bits, so small and large ones are both common
  function automatic longint unsigned rand_bits(int unsigned width);
    int unsigned bits;
    bits = below(width + 1);
    return (bits == 0) ? 0 : (rand64() >> (64 - bits));
  endfunction

  function automatic chip_t pick_length();
    case (below(
        6
    ))
      0, 1:    return chip_t'(1023);
      2:       return chip_t'(1 + below(31));
      3:       return chip_t'(1 + below(3));
      default: return chip_t'(1 + below(1023));
    endcase
  endfunction

  function automatic logic [31:0] pick_code_inc();
    case (below(
        5
    ))
      // 1.023 Mchip/s at 2 to 40 MHz
      0, 1:    return 32'(64'd4393751543 * 1023 / (2000 + below(38000)));
      2:       return rand32();
      3:       return 32'(rand_bits(32));
      default: return 32'(64'd4393751543 * 1023 / 16368) + below(4096) - 2048;
    endcase
  endfunction

  function automatic logic [31:0] pick_carr_inc();
    logic [31:0] value;
    case (below(
        4
    ))
      0:       value = rand32();
      1:       value = 32'(rand_bits(28));
      2:       value = 32'(-$signed({1'b0, 31'(rand_bits(31))}));
      default: value = 32'(-$signed(32'(rand_bits(26))));
    endcase
    return value;
  endfunction

  function automatic logic [31:0] pick_scale();
    case (below(
        6
    ))
      0:       return 32'h0080_0000;
      1:       return 32'h0200_0000;
      2:       return 32'h0100_0000;
      3:       return rand32();
      default: return 32'h0040_0000 + below(32'h0400_0000);
    endcase
  endfunction

  function automatic logic [31:0] pick_dead();
    case (below(
        5
    ))
      0:       return '0;
      1:       return 32'(below(256));
      2:       return rand32();
      3:       return 32'(rand_bits(32));
      default: return 32'(below(1 << 20));
    endcase
  endfunction

  function automatic context_t random_context(chip_t length);
    context_t ctx;
    for (int w = 0; w < ContextW / 64; w++) begin
      ctx[w*64+:64] = rand64();
    end
    ctx.code_phase.chip     = chip_t'(below(length));
    ctx.code_inc            = pick_code_inc();
    ctx.carr_inc            = pick_carr_inc();
    ctx.rates_next.code_inc = chance(70) ? pick_code_inc() : ctx.code_inc + below(64) - 32;
    ctx.rates_next.carr_inc = pick_carr_inc();
    if (chance(10)) ctx.epoch_count = 16'hffff;
    // Phase just short of the epoch end
    if (chance(15)) begin
      ctx.code_phase.chip = length - 1;
      ctx.code_phase.frac = ~32'(rand_bits(30));
    end
    return ctx;
  endfunction

  // Expected response of a wake, with the fields of a new start from the document
  function automatic prop_rsp_t expect_wake(prop_req_t r, chip_t length);
    prop_rsp_t e;
    int chip_o, frac_o, code_inc_o, carr_phase_o, carr_inc_o, carr_cycles_o, epoch_o, has_epoch_o;
    prop_wake_ref(int'(r.ctx.code_phase.chip), int'(r.ctx.code_phase.frac), int'(r.ctx.code_inc),
                  int'(r.ctx.carr_phase), int'(r.ctx.carr_inc), int'(r.ctx.carr_cycles),
                  int'(r.ctx.epoch_count), int'(r.ctx.rates_pending),
                  int'(r.ctx.rates_next.code_inc), int'(r.ctx.rates_next.carr_inc), int'(r.blocks),
                  int'(length), chip_o, frac_o, code_inc_o, carr_phase_o, carr_inc_o, carr_cycles_o,
                  epoch_o, has_epoch_o);
    e                     = '0;
    e.chan                = r.chan;
    e.gen                 = r.gen;
    e.ctx.code_phase.chip = chip_t'(chip_o);
    e.ctx.code_phase.frac = 32'(frac_o);
    e.ctx.code_inc        = 32'(code_inc_o);
    e.ctx.carr_phase      = 32'(carr_phase_o);
    e.ctx.carr_inc        = 32'(carr_inc_o);
    e.ctx.carr_cycles     = 32'(carr_cycles_o);
    e.ctx.epoch_count     = 16'(epoch_o);
    e.ctx.fresh           = 1'b1;
    e.ctx.cfg             = r.ctx.cfg;
    e.has_epoch           = 1'(has_epoch_o);
    return e;
  endfunction

  // Expected response of a rescale; wrap and advance_ok report what the reference saw
  function automatic prop_rsp_t expect_rescale(prop_req_t r, chip_t length, rs_scale_t s,
                                               output bit wrap, output bit advance_ok);
    prop_rsp_t e;
    int chip_o, frac_o, code_inc_o, carr_phase_o, carr_inc_o, carr_cycles_o, epoch_o;
    int prompt_behind_o, late_behind_o, next_code_o, next_carr_o, has_epoch_o, wrap_o;
    int advance_ok_o;
    prop_rescale_ref(int'(r.ctx.code_phase.chip), int'(r.ctx.code_phase.frac), int'(r.ctx.code_inc),
                     int'(r.ctx.carr_phase), int'(r.ctx.carr_inc), int'(r.ctx.carr_cycles),
                     int'(r.ctx.epoch_count), int'(r.ctx.prompt_behind), int'(r.ctx.late_behind),
                     int'(r.ctx.rates_pending), int'(r.ctx.rates_next.code_inc),
                     int'(r.ctx.rates_next.carr_inc), int'(length), int'(s.inc_scale), int'(s.dead),
                     int'(r.dead_advance), chip_o, frac_o, code_inc_o, carr_phase_o, carr_inc_o,
                     carr_cycles_o, epoch_o, prompt_behind_o, late_behind_o, next_code_o,
                     next_carr_o, has_epoch_o, wrap_o, advance_ok_o);
    e                         = '0;
    e.chan                    = r.chan;
    e.gen                     = r.gen;
    e.ctx                     = r.ctx;
    e.ctx.code_phase.chip     = chip_t'(chip_o);
    e.ctx.code_phase.frac     = 32'(frac_o);
    e.ctx.code_inc            = 32'(code_inc_o);
    e.ctx.carr_phase          = 32'(carr_phase_o);
    e.ctx.carr_inc            = 32'(carr_inc_o);
    e.ctx.carr_cycles         = 32'(carr_cycles_o);
    e.ctx.epoch_count         = 16'(epoch_o);
    e.ctx.prompt_behind       = 1'(prompt_behind_o);
    e.ctx.late_behind         = 1'(late_behind_o);
    e.ctx.reslew              = r.ctx.reslew || r.dead_advance;
    e.ctx.rates_next.code_inc = 32'(next_code_o);
    e.ctx.rates_next.carr_inc = 32'(next_carr_o);
    e.has_epoch               = 1'(has_epoch_o);
    wrap                      = wrap_o != 0;
    advance_ok                = advance_ok_o != 0;
    return e;
  endfunction

  function automatic void cover_bin(string name, bit hit);
    if (!case_hits.exists(name)) case_hits[name] = 0;
    if (hit) case_hits[name]++;
  endfunction

  // Stimulus changes a little after the edge, clear of the sampling
  task automatic step();
    @(posedge clk);
    #0.2;
  endtask

  task automatic issue(prop_req_t r, chip_t length, rs_scale_t s);
    expect_t   x;
    bit        wrap;
    bit        advance_ok;
    prop_rsp_t e;
    if (r.mode == PropWake) begin
      e = expect_wake(r, length);
      if (e.ctx.epoch_count != r.ctx.epoch_count) wake_epochs++;
    end else begin
      // The document keeps the advance below half a code period and a wrap needs late_behind clear
      e = expect_rescale(r, length, s, wrap, advance_ok);
      while (!advance_ok) begin
        s.dead = s.dead >> 1;
        e      = expect_rescale(r, length, s, wrap, advance_ok);
      end
      if (wrap && r.ctx.late_behind) begin
        r.ctx.late_behind = 1'b0;
        e                 = expect_rescale(r, length, s, wrap, advance_ok);
      end
      if (wrap) wraps++;
      cover_bin("rescale wrap from epoch 0xffff", wrap && r.ctx.epoch_count == 16'hffff);
      cover_bin("rescale wrap with rates pending", wrap && r.ctx.rates_pending);
      cover_bin("rescale advance with D = 0", r.dead_advance && s.dead == 0);
      cover_bin("rescale advance with D of 2^20 or more", r.dead_advance && s.dead >= (1 << 20));
      cover_bin("rescale without advance", !r.dead_advance);
      cover_bin("rescale has_epoch clear", !e.has_epoch);
      cover_bin("rescale has_epoch set without wrap", e.has_epoch && !wrap);
      cover_bin("rescale rates pending", r.ctx.rates_pending);
      cover_bin("rescale rates not pending", !r.ctx.rates_pending);
      cover_bin("rescale negative carrier increment", r.ctx.carr_inc[31]);
    end
    if (r.mode == PropWake) begin
      cover_bin("wake has_epoch set", e.has_epoch);
      cover_bin("wake has_epoch clear", !e.has_epoch);
      cover_bin("wake rates pending", r.ctx.rates_pending);
      cover_bin("wake rates not pending", !r.ctx.rates_pending);
      cover_bin("wake blocks 0", r.blocks == 0);
      cover_bin("wake blocks 2^24 - 1", r.blocks == PropBlocksW'(MaxBlocks));
      cover_bin("wake length 1023", length == 10'd1023);
      cover_bin("wake length below 32", length < 10'd32);
      cover_bin("wake length 1", length == 10'd1);
      cover_bin("wake negative carrier increment in force", e.ctx.carr_inc[31]);
      cover_bin("wake epoch count wraps", e.ctx.epoch_count < r.ctx.epoch_count);
    end
    // Hold the request until the unit takes it, then queue its expected response
    req_valid   = 1'b1;
    req         = r;
    code_length = length;
    scale       = s;
    cover_bin("request held while the unit is busy", !req_ready);
    while (!req_ready) begin
      held++;
      step();
    end
    x.due = cycle + ((r.mode == PropWake) ? WakeLatency : RescaleLatency);
    x.rsp = e;
    x.req = r;
    expected.push_back(x);
    issued++;
    step();
    idle();
  endtask

  task automatic idle();
    req_valid   = 1'b0;
    req         = prop_req_t'(rand64());
    code_length = chip_t'(rand32());
    scale       = rs_scale_t'(rand64());
  endtask

  function automatic prop_req_t random_request(chip_t length);
    prop_req_t r;
    r.mode         = chance(50) ? PropWake : PropRescale;
    r.chan         = chan_t'(below(NumChannels));
    r.gen          = gen_t'(rand32());
    r.ctx          = random_context(length);
    r.dead_advance = chance(75);
    case (below(
        8
    ))
      0:       r.blocks = '0;
      1:       r.blocks = PropBlocksW'(MaxBlocks);
      2:       r.blocks = PropBlocksW'(1 + below(4));
      3:       r.blocks = PropBlocksW'(MaxBlocks - below(1024));
      default: r.blocks = PropBlocksW'(rand_bits(PropBlocksW));
    endcase
    return r;
  endfunction

  // Directed corners, each issued back to back
  task automatic directed();
    chip_t            Lengths[4] = '{10'd1023, 10'd1, 10'd2, 10'd7};
    logic      [31:0] Deads  [3] = '{32'd0, 32'hffff_ffff, 32'd1};
    prop_req_t        r;
    rs_scale_t        s;
    chip_t            length;

    // Longest gap at the fastest code on the longest code, and with a one-chip code
    s = rs_scale_t'(rand64());
    foreach (Lengths[i]) begin
      length              = Lengths[i];
      r                   = random_request(length);
      r.mode              = PropWake;
      r.blocks            = PropBlocksW'(MaxBlocks);
      r.ctx.rates_pending = 1'b0;
      r.ctx.code_inc      = '1;
      r.ctx.carr_inc      = 32'h8000_0000;
      r.ctx.code_phase    = '{chip: length - 1, frac: '1};
      issue(r, length, s);
    end

    // No gap: phases stay, the epoch stays
    r        = random_request(10'd1023);
    r.mode   = PropWake;
    r.blocks = '0;
    issue(r, 10'd1023, s);

    // Rescale with no dead time, with the largest dead time, and without advance
    foreach (Deads[i]) begin
      r                 = random_request(10'd1023);
      r.mode            = PropRescale;
      r.dead_advance    = 1'b1;
      r.ctx.late_behind = 1'b0;
      r.ctx.code_inc    = 32'(64'd4393751543 * 1023 / 16368);
      s.inc_scale       = 32'h0080_0000;
      s.dead            = Deads[i];
      issue(r, 10'd1023, s);
    end

    // Wrap across the epoch boundary from epoch 0xffff, with and without pending rates
    for (int pending = 0; pending < 2; pending++) begin
      r                   = random_request(10'd1023);
      r.mode              = PropRescale;
      r.dead_advance      = 1'b1;
      r.ctx.late_behind   = 1'b0;
      r.ctx.prompt_behind = 1'b0;
      r.ctx.rates_pending = 1'(pending);
      r.ctx.epoch_count   = 16'hffff;
      r.ctx.code_inc      = 32'(64'd4393751543 * 1023 / 16368);
      r.ctx.code_phase    = '{chip: 10'd1022, frac: 32'hffff_0000};
      s.inc_scale         = 32'h0080_0000;
      s.dead              = 32'(256 * 16);
      issue(r, 10'd1023, s);
    end

    // Same on a short code
    r                 = random_request(10'd3);
    r.mode            = PropRescale;
    r.dead_advance    = 1'b1;
    r.ctx.late_behind = 1'b0;
    r.ctx.code_inc    = 32'h1000_0000;
    r.ctx.code_phase  = '{chip: 10'd2, frac: 32'hf000_0000};
    s.inc_scale       = 32'h0100_0000;
    s.dead            = 32'h0000_0400;
    issue(r, 10'd3, s);
    idle();
  endtask

  // Reset with a request in the unit and the next one waiting: neither may come out afterwards
  task automatic reset_in_flight();
    chip_t     length;
    prop_req_t r;
    rs_scale_t s;
    length      = pick_length();
    r           = random_request(length);
    s.inc_scale = pick_scale();
    s.dead      = pick_dead();
    issue(r, length, s);
    repeat (below(RescaleLatency - 2)) step();
    req_valid = 1'b1;
    req       = random_request(length);
    rst_n     = 1'b0;
    dropped += expected.size();
    expected.delete();
    repeat (3) step();
    idle();
    rst_n = 1'b1;
    repeat (2 * WakeLatency) step();
  endtask

  task automatic random_traffic(int count);
    int sent;
    int burst;
    sent = 0;
    while (sent < count) begin
      // Bursts of requests every cycle between short idle gaps
      burst = chance(30) ? 1 + below(200) : 1 + below(8);
      for (int k = 0; k < burst && sent < count; k++) begin
        prop_req_t r;
        rs_scale_t s;
        chip_t     length;
        length      = pick_length();
        r           = random_request(length);
        s.inc_scale = pick_scale();
        s.dead      = pick_dead();
        if (r.mode == PropRescale && chance(30)) begin
          r.ctx.code_phase.chip = length - 1;
          r.ctx.code_phase.frac = ~32'(rand_bits(28));
        end
        issue(r, length, s);
        sent++;
      end
      idle();
      repeat (below(4)) step();
    end
    idle();
  endtask

  // Field-by-field comparison so that a failure names what differs
  `define CHECK_FIELD(name, seen, want) \
    if ((seen) !== (want)) begin \
      if (failed < 20) $display("ERROR %s mode %0d chan %0d: seen %h, expected %h", name, \
                                x.req.mode, x.rsp.chan, seen, want); \
      bad = 1'b1; \
    end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if ($isunknown(rsp_valid)) begin
        $display("ERROR rsp_valid_o unknown at cycle %0d", cycle);
        failed++;
      end
      if (rsp_valid) begin
        if (expected.size() == 0) begin
          $display("ERROR response with nothing outstanding at cycle %0d", cycle);
          failed++;
        end else begin
          expect_t x;
          bit      bad;
          x   = expected.pop_front();
          bad = 1'b0;
          if (x.due != cycle) begin
            $display("ERROR response at cycle %0d, expected at %0d", cycle, x.due);
            bad = 1'b1;
          end
          `CHECK_FIELD("chan", rsp.chan, x.rsp.chan)
          `CHECK_FIELD("gen", rsp.gen, x.rsp.gen)
          `CHECK_FIELD("has_epoch", rsp.has_epoch, x.rsp.has_epoch)
          `CHECK_FIELD("code_phase.chip", rsp.ctx.code_phase.chip, x.rsp.ctx.code_phase.chip)
          `CHECK_FIELD("code_phase.frac", rsp.ctx.code_phase.frac, x.rsp.ctx.code_phase.frac)
          `CHECK_FIELD("code_inc", rsp.ctx.code_inc, x.rsp.ctx.code_inc)
          `CHECK_FIELD("carr_phase", rsp.ctx.carr_phase, x.rsp.ctx.carr_phase)
          `CHECK_FIELD("carr_inc", rsp.ctx.carr_inc, x.rsp.ctx.carr_inc)
          `CHECK_FIELD("carr_cycles", rsp.ctx.carr_cycles, x.rsp.ctx.carr_cycles)
          `CHECK_FIELD("lfsr1", rsp.ctx.lfsr1, x.rsp.ctx.lfsr1)
          `CHECK_FIELD("lfsr2", rsp.ctx.lfsr2, x.rsp.ctx.lfsr2)
          `CHECK_FIELD("fresh", rsp.ctx.fresh, x.rsp.ctx.fresh)
          `CHECK_FIELD("reslew", rsp.ctx.reslew, x.rsp.ctx.reslew)
          `CHECK_FIELD("acc", rsp.ctx.acc, x.rsp.ctx.acc)
          `CHECK_FIELD("early_dump", rsp.ctx.early_dump, x.rsp.ctx.early_dump)
          `CHECK_FIELD("prompt_dump", rsp.ctx.prompt_dump, x.rsp.ctx.prompt_dump)
          `CHECK_FIELD("early_ahead", rsp.ctx.early_ahead, x.rsp.ctx.early_ahead)
          `CHECK_FIELD("prompt_behind", rsp.ctx.prompt_behind, x.rsp.ctx.prompt_behind)
          `CHECK_FIELD("late_behind", rsp.ctx.late_behind, x.rsp.ctx.late_behind)
          `CHECK_FIELD("late_discard", rsp.ctx.late_discard, x.rsp.ctx.late_discard)
          `CHECK_FIELD("epoch_count", rsp.ctx.epoch_count, x.rsp.ctx.epoch_count)
          `CHECK_FIELD("rates_pending", rsp.ctx.rates_pending, x.rsp.ctx.rates_pending)
          `CHECK_FIELD("rates_next", rsp.ctx.rates_next, x.rsp.ctx.rates_next)
          `CHECK_FIELD("cfg", rsp.ctx.cfg, x.rsp.ctx.cfg)
          `CHECK_FIELD("dump_cfg", rsp.ctx.dump_cfg, x.rsp.ctx.dump_cfg)
          `CHECK_FIELD("cfg_changed", rsp.ctx.cfg_changed, x.rsp.ctx.cfg_changed)
          `CHECK_FIELD("dump_cfg_changed", rsp.ctx.dump_cfg_changed, x.rsp.ctx.dump_cfg_changed)
          `CHECK_FIELD("latch_pending", rsp.ctx.latch_pending, x.rsp.ctx.latch_pending)
          `CHECK_FIELD("latch_marker", rsp.ctx.latch_marker, x.rsp.ctx.latch_marker)
          `CHECK_FIELD("dump_latch_marker", rsp.ctx.dump_latch_marker, x.rsp.ctx.dump_latch_marker)
          `CHECK_FIELD("spare", rsp.ctx.spare, x.rsp.ctx.spare)
          `CHECK_FIELD("whole response", rsp, x.rsp)
          if (bad) failed++;
          else passed++;
        end
      end else if (expected.size() != 0 && expected[0].due <= cycle) begin
        $display("ERROR no response at cycle %0d", cycle);
        failed++;
        void'(expected.pop_front());
      end
    end
  end

  initial begin
    int seed;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 40000;
    prop_seed(seed);
    cycle       = 0;
    passed      = 0;
    failed      = 0;
    issued      = 0;
    dropped     = 0;
    wraps       = 0;
    wake_epochs = 0;
    held        = 0;
    rst_n       = 1'b0;
    idle();
    repeat (4) step();
    rst_n = 1'b1;
    step();

    directed();
    repeat (30) step();
    random_traffic(count / 2);
    reset_in_flight();
    random_traffic(count - count / 2);
    repeat (WakeLatency + 8) step();

    foreach (case_hits[name]) begin
      $display("case %-45s %0d", name, case_hits[name]);
      if (case_hits[name] == 0) begin
        $display("ERROR case never reached: %s", name);
        failed++;
      end
    end

    if (expected.size() != 0) begin
      $display("ERROR %0d responses missing", expected.size());
      failed += expected.size();
    end
    $display("seed %0d: %0d rescale wraps, %0d wakes across an epoch, %0d cycles held", seed,
             wraps, wake_epochs, held);
    if (failed == 0 && passed == issued - dropped && passed >= count)
      $display("PASS seed %0d", seed);
    else $display("FAIL seed %0d", seed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
