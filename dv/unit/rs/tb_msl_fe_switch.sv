// Unit testbench for the rate-switch strobe and events of msl_fe_port with the sample ring:
// strobe position against the ring's sample index, event timing and cancel by a front-end reset
`timescale 1ps / 1ps

module tb_msl_fe_switch;
  import msl_pkg::*;
  import msl_rs_pkg::*;

  localparam int unsigned CorePeriod = 2000;
  localparam int unsigned Switches = 6;
  localparam int unsigned MaxSamples = 1 << 20;

  logic        fe_clk = 1'b0;
  logic        core_clk = 1'b0;
  logic        fe_rst_n = 1'b1;
  logic        core_rst_pin_n = 1'b1;
  logic        core_rst_n;
  int unsigned fe_period = 5000;

  always #(CorePeriod / 2) core_clk = !core_clk;
  // Sample clock with a clock mux: once the strobe is seen, one more old edge comes without a
  // sample, then the clock stops for the dead time and goes on at the new period
  int unsigned switch_countdown;
  int unsigned next_period;
  longint      dead_time;

  initial begin
    forever begin
      #(fe_period / 2) fe_clk = 1'b1;
      #(fe_period / 2) fe_clk = 1'b0;
      if (switch_countdown != 0) begin
        switch_countdown--;
        if (switch_countdown == 0) begin
          #(dead_time);
          fe_period = next_period;
        end
      end
    end
  end

  msl_sync_reset u_core_reset (
      .clk_i      (core_clk),
      .rst_ni     (core_rst_pin_n),
      .test_mode_i(1'b0),
      .rst_no     (core_rst_n)
  );

  // DUT connections
  logic             [SlotW-1:0] fe_data;
  logic                         fe_valid;
  logic                         fe_rate_switch;
  logic                         word_valid;
  ring_word_t                   word;
  logic                         clearing;
  logic                         clear_start;
  logic             [     31:0] lost_count;
  logic                         rs_arm;
  rs_target_t                   rs_target;
  rs_event_e                    rs_event;
  sample_index_t                sample_index;
  block_t                       write_block;
  block_t                       stream_start;
  logic                         word_strobe;
  ring_word_t                   word_written;

  ring_word_write_t             word_write;

  assign word_valid = word_write.valid;
  assign word       = word_write.word;

  msl_fe_port u_fe (
      .fe_clk_i        (fe_clk),
      .fe_rst_ni       (fe_rst_n),
      .fe_data_i       (fe_data),
      .fe_valid_i      (fe_valid),
      .fe_blank_i      (1'b0),
      .fe_rate_switch_o(fe_rate_switch),
      .clk_i           (core_clk),
      .rst_ni          (core_rst_n),
      .test_mode_i     (1'b0),
      .clk_force_i     (1'b0),
      .cfg_i           ('{format: FmtComplex2, default: '0}),
      .word_o          (word_write),
      .clearing_o      (clearing),
      .clear_start_o   (clear_start),
      .lost_count_o    (lost_count),
      .rs_arm_i        ('{arm: rs_arm, target: rs_target}),
      .rs_event_o      (rs_event)
  );

  msl_sample_ring u_ring (
      .clk_i               (core_clk),
      .rst_ni              (core_rst_n),
      .sleep_i             (1'b0),
      .awake_i             (1'b1),
      .clk_req_o           (),
      .write_enable_i      (1'b1),
      .word_i              (word_write),
      .clearing_i          (clearing),
      .sample_index_o      (sample_index),
      .write_block_o       (write_block),
      .stream_start_block_o(stream_start),
      .word_strobe_o       (word_strobe),
      .word_written_o      (word_written),
      .cap_req_i           ('0),
      .cap_rsp_o           (),
      .lane_req_i          ('0),
      .lane_rsp_o          ()
  );

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // Sample source: every driven sample gets a number n and random data, and we remember the time
  // of the edge that takes it
  logic        [SlotW-1:0] driven_data   [MaxSamples];
  longint                  taken_time    [MaxSamples];
  int                      driven;
  int                      taken_at_edge [         3];
  int unsigned             gap_percent;

  // The strobe is high in the cycle after the edge that takes the last old sample, so we read
  // it before the history moves
  int                      strobe_sample;
  int                      strobes;

  always @(posedge fe_clk) begin
    if (fe_rst_n && fe_rate_switch) begin
      strobes++;
      strobe_sample = taken_at_edge[0];
    end
    taken_at_edge[1] = taken_at_edge[0];
    taken_at_edge[0] = fe_valid ? driven - 1 : -1;
    if (fe_valid) taken_time[driven-1] = $time;
    #1;
    fe_valid = ($urandom_range(99, 0) >= gap_percent) && (driven < MaxSamples);
    if (fe_rst_n && fe_rate_switch) begin
      fe_valid         = 1'b0;
      switch_countdown = 2;
      next_period      = CorePeriod * $urandom_range(60, 15) / 10;
      dead_time        = longint'($urandom_range(5_000_000, 0));
    end
    if (fe_valid) begin
      fe_data             = SlotW'($urandom());
      driven_data[driven] = fe_data;
      driven++;
    end
  end

  // Ring words by sample index
  logic [SlotW-1:0] ring_data[longint];

  always @(posedge core_clk) begin
    if (core_rst_n && word_strobe) begin
      for (int s = 0; s < SamplesPerWord; s++) begin
        ring_data[longint'(sample_index)+s] = word_written.slot[s];
      end
    end
  end

  // Event code seen in the core
  longint last_event_time;
  longint first_event_time;
  int     event_steps;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (rs_event == RsEventLast && last_event_time < 0) last_event_time = $time;
      if (rs_event == RsEventFirst && first_event_time < 0) first_event_time = $time;
    end
  end

  // Finds the driven sample that the ring holds at index, from the 16 samples of its word
  function automatic int sample_of_index(longint index, int from);
    longint word_base;
    word_base = index - (index % SamplesPerWord);
    for (int n = from; n < driven - SamplesPerWord; n++) begin
      bit match;
      match = 1'b1;
      for (int s = 0; s < SamplesPerWord; s++) begin
        if (!ring_data.exists(word_base + s) || ring_data[word_base+s] != driven_data[n+s]) begin
          match = 1'b0;
          break;
        end
      end
      if (match) return n + int'(index - word_base);
    end
    return -1;
  endfunction

  // One switch: arm as the rate switch would, then check where the strobe fell
  task automatic run_switch(bit reset_during);
    block_t block;
    int     start_sample;
    int     strobes_before;
    longint expected_cycles;
    longint seen_cycles;
    int     last_sample;

    // Wait for the stream to run, then take B = w + 4 relative to the stream start
    repeat ($urandom_range(3000, 10)) @(posedge core_clk);
    while (clearing) @(posedge core_clk);
    repeat (2) @(posedge core_clk);
    while (rs_event != RsEventNone) @(posedge core_clk);
    block            = write_block + block_t'(SwitchLead);
    rs_target        = rs_target_t'(block - stream_start);
    strobes_before   = strobes;
    strobe_sample    = -1;
    last_event_time  = -1;
    first_event_time = -1;
    @(posedge core_clk);
    rs_arm = 1'b1;

    if (reset_during) begin
      repeat ($urandom_range(200, 20)) @(posedge fe_clk);
      fe_rst_n = 1'b0;
      repeat (3) @(posedge fe_clk);
      fe_rst_n = 1'b1;
      // The rate switch drops the level on the stream break that the clear raises
      while (!clearing) @(posedge core_clk);
      repeat (2) @(posedge core_clk);
      @(posedge core_clk);
      rs_arm = 1'b0;
      repeat (6000) @(posedge fe_clk);
      check(strobes == strobes_before, "strobe after a cancelled switch");
      return;
    end

    while (first_event_time < 0) @(posedge core_clk);
    repeat ($urandom_range(40, 1)) @(posedge core_clk);
    rs_arm = 1'b0;
    repeat (2000) @(posedge core_clk);

    check(strobes == strobes_before + 1, $sformatf("%0d strobes", strobes - strobes_before));
    check(strobe_sample >= 0, "strobe without a sample taken");
    if (strobe_sample < 0) return;

    // The strobed sample is the one the ring holds at 1,024 B - 1, and the next one is 1,024 B
    start_sample = sample_of_index(longint'(block) * BlockSamples - 1, strobe_sample - 4000);
    check(start_sample == strobe_sample, $sformatf(
          "strobe after sample %0d, ring holds it at %0d", strobe_sample, start_sample));
    last_sample = sample_of_index(longint'(block) * BlockSamples, strobe_sample - 4000);
    check(last_sample == strobe_sample + 1, "first new sample");

    // M matches the time between the two samples to one core cycle
    expected_cycles = (taken_time[strobe_sample+1] - taken_time[strobe_sample]) / CorePeriod;
    seen_cycles     = (first_event_time - last_event_time) / CorePeriod;
    check(seen_cycles >= expected_cycles - 1 && seen_cycles <= expected_cycles + 1, $sformatf(
          "M %0d, samples %0d core cycles apart", seen_cycles, expected_cycles));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fe_period        = CorePeriod * $urandom_range(60, 15) / 10;
    gap_percent      = (seed % 2 == 0) ? 20 : 0;
    fe_valid         = 1'b0;
    fe_data          = '0;
    switch_countdown = 0;
    rs_arm           = 1'b0;
    rs_target        = '0;
    driven           = 0;
    strobes          = 0;
    for (int i = 0; i < 2; i++) taken_at_edge[i] = -1;
    #1;
    fe_rst_n       = 1'b0;
    core_rst_pin_n = 1'b0;
    repeat (5) @(posedge core_clk);
    repeat (3) @(posedge fe_clk);
    fe_rst_n       = 1'b1;
    core_rst_pin_n = 1'b1;

    for (int i = 0; i < Switches; i++) begin
      run_switch(i == 3);
      $display("switch %0d done at %0t, %0d strobes", i, $time, strobes);
    end

    check(strobes == Switches - 1, "strobe count");
    $display("seed %0d: fe period %0d ps, gaps %0d%%, %0d samples", seed, fe_period, gap_percent,
             driven);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

  initial begin
    #2_000_000_000;
    $display("ERROR time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
