// Unit testbench for the latch conversion of a rate switch in msl_meas, against the formula of
// the rate-switch rules on 80-bit running sums, and for period writes while the latch runs
`timescale 1ns / 1ps

module tb_msl_meas_switch;
  import msl_pkg::*;
  import msl_rs_pkg::*;

  localparam longint unsigned LatchDistance = 67_584;
  localparam int unsigned Cases = 40;

  typedef logic [79:0] sum_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  meas_cfg_t     cfg;
  logic          enable_set;
  rs_meas_t      rs;
  sample_index_t sample_index;
  logic          latch_valid;
  sample_index_t latch_sample;
  meas_latch_t   latch;

  assign latch_valid  = latch.valid;
  assign latch_sample = latch.sample;
  chan_status_t [NumChannels-1:0] status;

  msl_meas u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .enable_set_i  (enable_set),
      .rs_i          (rs),
      .sample_index_i(sample_index),
      .latch_o       (latch),
      .slot_i        ('0),
      .out_valid_i   (1'b0),
      .out_i         ('0),
      .status_i      (status),
      .in_flight_i   ('0),
      .rec_valid_o   (),
      .rec_o         (),
      .done_o        ()
  );

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;
  int unsigned converted_now;
  int unsigned converted_later;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // S_new = 1,024 B + ((S - 1,024 B) x RS_RATIO >> 24) - D x 2^8, in 2^-16 sample
  function automatic sum_t convert(sum_t sum, longint unsigned block, logic [31:0] ratio,
                                   logic [31:0] dead);
    logic [159:0] base;
    logic [159:0] scaled;
    logic [159:0] dead_units;
    base       = 160'(block) << 26;
    scaled     = ((160'(sum) - base) * 160'(ratio)) >> 24;
    dead_units = 160'(dead) << 8;
    // A latch that the dead interval carries back before B is taken as the first sample of B
    if (scaled < dead_units) return sum_t'(base);
    return sum_t'(base + scaled - dead_units);
  endfunction

  function automatic sum_t add_period(sum_t sum, logic [31:0] period_int, logic [15:0] period_frac);
    return sum + {32'd0, period_int, period_frac};
  endfunction

  task automatic advance_to(sum_t sum);
    sample_index = sum[79:16] + LatchDistance + 64'($urandom_range(2000, 0));
    repeat (8) @(negedge clk);
  endtask

  // One switch: the latch is enabled at first, go rises with the writer near block B
  task automatic run_case(longint unsigned block, sum_t first, logic [31:0] old_int,
                          logic [15:0] old_frac, logic [31:0] new_int, logic [15:0] new_frac,
                          logic [31:0] ratio, logic [31:0] dead);
    sum_t expected;
    bit   after;

    // Enabling the latch clears the fraction of the running sum
    first[15:0] = '0;
    @(negedge clk);
    cfg = '{
        enable: 1'b1,
        period_int: old_int,
        period_frac: old_frac,
        period_held: 1'b0,
        first: first[79:16]
    };
    enable_set = 1'b1;
    sample_index = (block - 64'($urandom_range(3, 0))) << 10;
    @(negedge clk);
    enable_set = 1'b0;
    repeat (6) @(negedge clk);
    check(latch_sample == first[79:16], "latch after enable");

    rs = '{
        go: 1'b1,
        block: block_t'(block),
        ratio: ratio,
        dead: dead,
        period_int: new_int,
        period_frac: new_frac
    };
    sample_index = (block + 64'($urandom_range(2, 0))) << 10;
    after = first >= (sum_t'(block) << 26);
    repeat (30) @(negedge clk);

    if (after) begin
      expected = convert(first, block, ratio, dead);
      check(latch_sample == expected[79:16], $sformatf(
            "latch at go %h, expected %h", latch_sample, expected[79:16]));
      converted_now++;
    end else begin
      check(latch_sample == first[79:16], "latch before B moved at go");
      advance_to(first);
      repeat (30) @(negedge clk);
      expected = convert(add_period(first, old_int, old_frac), block, ratio, dead);
      check(latch_sample == expected[79:16], $sformatf(
            "next latch %h, expected %h", latch_sample, expected[79:16]));
      converted_later++;
    end

    // Later latches add the new period, before and after the commit
    advance_to(expected);
    expected = add_period(expected, new_int, new_frac);
    check(latch_sample == expected[79:16], $sformatf(
          "latch after the switch %h, expected %h", latch_sample, expected[79:16]));
    rs.go           = 1'b0;
    cfg.period_int  = new_int;
    cfg.period_frac = new_frac;
    advance_to(expected);
    expected = add_period(expected, new_int, new_frac);
    check(latch_sample == expected[79:16], $sformatf(
          "latch after the commit %h, expected %h", latch_sample, expected[79:16]));
  endtask

  // Waits for the next advance and applies a period write at the edge that takes it
  task automatic write_at_advance(logic [31:0] period_int, logic [15:0] period_frac, logic held);
    sample_index = latch_sample + LatchDistance + 64'($urandom_range(2000, 0));
    do @(negedge clk); while (!u_dut.u_latch.advance);
    @(posedge clk);
    cfg.period_int  <= period_int;
    cfg.period_frac <= period_frac;
    cfg.period_held <= held;
    repeat (8) @(negedge clk);
  endtask

  // Period writes while the latch runs: each step is the period copied at the load or advance that
  // reached the latch before it, and a held MEAS_PERIOD_INT is not copied
  task automatic run_period_case(sum_t first, logic [31:0] int0, logic [15:0] frac0,
                                 logic [31:0] int1, logic [15:0] frac1);
    sum_t expected;
    sum_t after;

    first[15:0] = '0;
    @(negedge clk);
    cfg = '{
        enable: 1'b1,
        period_int: int0,
        period_frac: frac0,
        period_held: 1'b0,
        first: first[79:16]
    };
    enable_set = 1'b1;
    sample_index = first[79:16] - 64'd100_000;
    @(negedge clk);
    enable_set = 1'b0;
    repeat (6) @(negedge clk);
    expected        = first;

    // Written while latch 0 waits: latch 1 keeps the old step, latch 2 takes the new one
    cfg.period_int  = int1;
    cfg.period_frac = frac1;
    advance_to(expected);
    expected = add_period(expected, int0, frac0);
    check(latch_sample == expected[79:16], "latch 1 after a write at latch 0 keeps the old period");
    advance_to(expected);
    expected = add_period(expected, int1, frac1);
    check(latch_sample == expected[79:16], "latch 2 takes the new period");

    // Written in the cycle of an advance: the old period for that step, the new one after it
    write_at_advance(int0, frac0, 1'b0);
    expected = add_period(expected, int1, frac1);
    check(latch_sample == expected[79:16], "write in the advance cycle not in its copy");
    advance_to(expected);
    expected = add_period(expected, int1, frac1);
    check(latch_sample == expected[79:16], "step after the advance-cycle write still old");
    advance_to(expected);
    expected = add_period(expected, int0, frac0);
    check(latch_sample == expected[79:16], "advance-cycle write copied at the next advance");

    // MEAS_PERIOD_INT alone holds the copy, even across two advances
    cfg.period_int  = int1;
    cfg.period_held = 1'b1;
    advance_to(expected);
    expected = add_period(expected, int0, frac0);
    advance_to(expected);
    expected = add_period(expected, int0, frac0);
    check(latch_sample == expected[79:16], "held MEAS_PERIOD_INT not copied");
    advance_to(expected);
    expected = add_period(expected, int0, frac0);
    check(latch_sample == expected[79:16], "held MEAS_PERIOD_INT still not copied");
    cfg.period_frac = frac1;
    cfg.period_held = 1'b0;
    advance_to(expected);
    expected = add_period(expected, int0, frac0);
    after    = add_period(expected, int1, frac1);
    check(latch_sample == expected[79:16], "pair copied at the advance after MEAS_PERIOD_FRAC");
    check(u_dut.u_latch.after_q == after[79:16], "next latch prepared from the new pair");
    advance_to(expected);
    check(latch_sample == after[79:16], "new pair in use");

    // A load copies the registers as they stand, held or not
    cfg.period_int  = int0;
    cfg.period_held = 1'b1;
    @(negedge clk);
    enable_set   = 1'b1;
    sample_index = first[79:16] - 64'd100_000;
    @(negedge clk);
    enable_set = 1'b0;
    repeat (6) @(negedge clk);
    advance_to(first);
    expected = add_period(first, int0, frac1);
    check(latch_sample == expected[79:16], "load copies a held MEAS_PERIOD_INT");
    cfg.period_held = 1'b0;
  endtask

  initial begin
    longint unsigned        block;
    sum_t                   first;
    logic            [31:0] ratio;
    logic            [31:0] old_int;
    logic            [31:0] new_int;
    logic            [31:0] dead;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cfg          = '0;
    enable_set   = 1'b0;
    rs           = '0;
    sample_index = '0;
    for (int c = 0; c < NumChannels; c++) status[c] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // 16 to 32 MHz with a latch 1,000 samples after B, and with one 3,000 samples before it
    run_case(64'd5000, (sum_t'(5000) << 26) + 80'h3E8_0000, 32'd16_000_000, 16'd0, 32'd32_000_000,
             16'd0, 32'h0200_0000, 32'd15);
    run_case(64'd5000, (sum_t'(5000) << 26) - 80'hBB8_0000, 32'd16_000_000, 16'd0, 32'd32_000_000,
             16'd0, 32'h0200_0000, 32'd15);

    // Latches two samples into B with 159.9 samples of dead time, and one that lands exactly on
    // B, are taken as the first sample of B
    run_case(64'd6000, (sum_t'(6000) << 26) + 80'h2_0000, 32'd16_000_000, 16'd0, 32'd32_000_000,
             16'd0, 32'h0200_0000, 32'd40_939);
    run_case(64'd6100, (sum_t'(6100) << 26) + 80'h50_0000, 32'd16_000_000, 16'd0, 32'd32_000_000,
             16'd0, 32'h0200_0000, 32'd40_960);

    // Scaled differences that are whole multiples of 2^16 samples, so subtracting D borrows
    // through the low word
    for (int k = 1; k <= 4; k++) begin
      run_case(64'd7000 + 64'(k), (sum_t'(7000 + k) << 26) + (sum_t'(k * 32_768) << 16),
               32'd16_000_000, 16'd0, 32'd32_000_000, 16'd0, 32'h0200_0000, $urandom_range(5000, 1
               ));
    end

    for (int i = 0; i < Cases; i++) begin
      // Blocks with upper bits set and low words near the 32-bit wrap
      block = {22'($urandom_range(3, 0) == 0 ? $urandom() : 0), 32'($urandom())};
      if ($urandom_range(3, 0) == 0) block[31:0] = 32'hFFFF_FFFF - 32'($urandom_range(2, 0));
      if ($urandom_range(1, 0)) begin
        first = (sum_t'(block) << 26) + sum_t'({$urandom_range(200_000, 0), 16'd0});
      end else begin
        first = (sum_t'(block) << 26) - sum_t'({$urandom_range(60_000, 1), 16'd0});
      end
      ratio   = $urandom_range(32'h0400_0000, 32'h0040_0000);
      old_int = $urandom_range(40_000_000, 131_072);
      new_int = $urandom_range(40_000_000, 131_072);
      dead    = $urandom_range(1, 0) ? $urandom_range(5000, 0) : $urandom_range(32'h00FF_FFFF, 0);
      run_case(block, first, old_int, 16'($urandom()), new_int, 16'($urandom()), ratio, dead);
    end

    run_period_case(sum_t'(64'd1_000_000) << 16, 32'd131_072, 16'hFFFF, 32'd200_001, 16'h0001);
    for (int i = 0; i < 8; i++) begin
      run_period_case({16'd0, 32'($urandom()), 32'($urandom())}, $urandom_range(40_000_000, 131_072
                      ), 16'($urandom()), $urandom_range(40_000_000, 131_072), 16'($urandom()));
    end

    check(converted_now > 5 && converted_later > 5, "conversion mix");
    $display("seed %0d: %0d converted at go, %0d at the next advance", seed, converted_now,
             converted_later);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
